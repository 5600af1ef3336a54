#!/usr/bin/env python3

import argparse
import hashlib
import hmac
import random
import struct
import sys

# SHA-256 examples published with the Secure Hash Standard (one block, two blocks)
PUBLISHED_SHA = [
    (b"abc", "ba7816bf8f01cfea414140de5dae2223b00361a396177a9cb410ff61f20015ad"),
    (b"abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq",
     "248d6a61d20638b8e5c026930c3e6039a33ce45964ff2167f6ecedd419db06c1"),
]

# Identifiers and Test Vectors for HMAC-SHA-224, HMAC-SHA-256, HMAC-SHA-384, and HMAC-SHA-512,
# section 4, test cases 1 to 4, 6 and 7. Case 5 truncates the tag and is left out.
LONG_KEY_DATA = (b"This is a test using a larger than block-size key and a larger than block-size"
                 b" data. The key needs to be hashed before being used by the HMAC algorithm.")
PUBLISHED_HMAC = [
    (b"\x0b" * 20, b"Hi There",
     "b0344c61d8db38535ca8afceaf0bf12b881dc200c9833da726e9376c2e32cff7"),
    (b"Jefe", b"what do ya want for nothing?",
     "5bdcc146bf60754e6a042426089575c75a003f089d2739839dec58b964ec3843"),
    (b"\xaa" * 20, b"\xdd" * 50,
     "773ea91e36800e46854db8ebd09181a72959098b3ef8c122d9635514ced565fe"),
    (bytes(range(1, 26)), b"\xcd" * 50,
     "82558a389a443c0ea4cc819899f2083a85f0faa3e578f8077a2e3ff46729665b"),
    (b"\xaa" * 131, b"Test Using Larger Than Block-Size Key - Hash Key First",
     "60e431591ee0b67f0d8a26aacbf5b77f8e0bc6213728c5140546040f0ee37f54"),
    (b"\xaa" * 131, LONG_KEY_DATA,
     "9b09ffa71b942fcb27635fbcd5b0e944bfdc63644f0713938a7f51535c3a35e2"),
]

FORMAT = 0x414C4254
EDGE_LENGTHS = [0, 1, 55, 56, 57, 63, 64, 65, 119, 120, 127, 128, 129, 4160]
RANDOM_MESSAGES = 120
MAX_LENGTH = 3000
TABLES = 6


def text(data):
    return data.hex() if data else "-"


def tag_message(version, crc, table):
    header = struct.pack(">III", FORMAT, version, crc) + bytes(52)
    return header + table


# One vector a line, in hex with '-' for no bytes: sha MESSAGE DIGEST, hmac KEY MESSAGE TAG,
# table KEY VERSION CRC TABLE TAG
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    draw = random.Random(args.seed)
    lines = []

    # Published examples, checked here first so that a wrong digest is seen as such
    for message, digest in PUBLISHED_SHA:
        if hashlib.sha256(message).hexdigest() != digest:
            sys.exit(f"hashlib disagrees with the published digest of {message!r}")
        lines.append(f"sha {text(message)} {digest}")
    for key, message, tag in PUBLISHED_HMAC:
        if hmac.new(key, message, hashlib.sha256).hexdigest() != tag:
            sys.exit(f"hmac disagrees with the published tag for key {key.hex()}")
        lines.append(f"hmac {text(key)} {text(message)} {tag}")

    # Random messages, every padding edge first
    lengths = EDGE_LENGTHS + [draw.randrange(MAX_LENGTH + 1) for _ in range(RANDOM_MESSAGES)]
    for length in lengths:
        message = draw.randbytes(length)
        lines.append(f"sha {text(message)} {hashlib.sha256(message).hexdigest()}")
    for length in lengths:
        key_length = draw.choice([32, 32, 32, 0, 1, 31, 33, 64, 65, draw.randrange(200)])
        key = draw.randbytes(key_length)
        message = draw.randbytes(length)
        lines.append(f"hmac {text(key)} {text(message)} "
                     f"{hmac.new(key, message, hashlib.sha256).hexdigest()}")

    # Random tables with the block's header, one of them all zeros with a zero key
    for number in range(TABLES):
        plain = number == 0
        key = bytes(32) if plain else draw.randbytes(32)
        version = 0 if plain else draw.choice([1, 0xFFFFFFFF, draw.getrandbits(32)])
        crc = 0 if plain else draw.getrandbits(32)
        table = bytes(4096) if plain else draw.randbytes(4096)
        tag = hmac.new(key, tag_message(version, crc, table), hashlib.sha256).hexdigest()
        lines.append(f"table {key.hex()} {version:08x} {crc:08x} {table.hex()} {tag}")

    sys.stdout.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
