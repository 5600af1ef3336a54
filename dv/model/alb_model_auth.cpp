#include "alb_model_auth.h"

namespace alb {

namespace {

// Round constants, Secure Hash Standard section 4.2.2
constexpr std::array<uint32_t, 64> kRound = {
    0x428a2f98, 0x71374491, 0xb5c0fbcf, 0xe9b5dba5, 0x3956c25b, 0x59f111f1, 0x923f82a4, 0xab1c5ed5,
    0xd807aa98, 0x12835b01, 0x243185be, 0x550c7dc3, 0x72be5d74, 0x80deb1fe, 0x9bdc06a7, 0xc19bf174,
    0xe49b69c1, 0xefbe4786, 0x0fc19dc6, 0x240ca1cc, 0x2de92c6f, 0x4a7484aa, 0x5cb0a9dc, 0x76f988da,
    0x983e5152, 0xa831c66d, 0xb00327c8, 0xbf597fc7, 0xc6e00bf3, 0xd5a79147, 0x06ca6351, 0x14292967,
    0x27b70a85, 0x2e1b2138, 0x4d2c6dfc, 0x53380d13, 0x650a7354, 0x766a0abb, 0x81c2c92e, 0x92722c85,
    0xa2bfe8a1, 0xa81a664b, 0xc24b8b70, 0xc76c51a3, 0xd192e819, 0xd6990624, 0xf40e3585, 0x106aa070,
    0x19a4c116, 0x1e376c08, 0x2748774c, 0x34b0bcb5, 0x391c0cb3, 0x4ed8aa4a, 0x5b9cca4f, 0x682e6ff3,
    0x748f82ee, 0x78a5636f, 0x84c87814, 0x8cc70208, 0x90befffa, 0xa4506ceb, 0xbef9a3f7, 0xc67178f2};

// Initial hash value, Secure Hash Standard section 5.3.3
constexpr std::array<uint32_t, 8> kInitial = {0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
                                              0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19};

uint32_t rotr(uint32_t x, unsigned n) { return (x >> n) | (x << (32 - n)); }
uint32_t choose(uint32_t x, uint32_t y, uint32_t z) { return (x & y) ^ (~x & z); }
uint32_t majority(uint32_t x, uint32_t y, uint32_t z) { return (x & y) ^ (x & z) ^ (y & z); }
uint32_t big_sigma0(uint32_t x) { return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22); }
uint32_t big_sigma1(uint32_t x) { return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25); }
uint32_t small_sigma0(uint32_t x) { return rotr(x, 7) ^ rotr(x, 18) ^ (x >> 3); }
uint32_t small_sigma1(uint32_t x) { return rotr(x, 17) ^ rotr(x, 19) ^ (x >> 10); }

uint32_t load_word(const uint8_t *bytes) {
  return (uint32_t(bytes[0]) << 24) | (uint32_t(bytes[1]) << 16) | (uint32_t(bytes[2]) << 8) |
         bytes[3];
}

void store_word(uint8_t *bytes, uint32_t word) {
  for (unsigned i = 0; i < 4; i++) bytes[i] = uint8_t(word >> (24 - 8 * i));
}

// One compression, Secure Hash Standard section 6.2.2
void compress(std::array<uint32_t, 8> &hash, const uint8_t *block) {
  std::array<uint32_t, 64> schedule;
  for (unsigned t = 0; t < 16; t++) schedule[t] = load_word(block + 4 * t);
  for (unsigned t = 16; t < 64; t++)
    schedule[t] = small_sigma1(schedule[t - 2]) + schedule[t - 7] + small_sigma0(schedule[t - 15]) +
                  schedule[t - 16];

  uint32_t a = hash[0], b = hash[1], c = hash[2], d = hash[3];
  uint32_t e = hash[4], f = hash[5], g = hash[6], h = hash[7];
  for (unsigned t = 0; t < 64; t++) {
    uint32_t t1 = h + big_sigma1(e) + choose(e, f, g) + kRound[t] + schedule[t];
    uint32_t t2 = big_sigma0(a) + majority(a, b, c);
    h = g;
    g = f;
    f = e;
    e = d + t1;
    d = c;
    c = b;
    b = a;
    a = t1 + t2;
  }

  hash[0] += a;
  hash[1] += b;
  hash[2] += c;
  hash[3] += d;
  hash[4] += e;
  hash[5] += f;
  hash[6] += g;
  hash[7] += h;
}

}  // namespace

Digest sha256(const uint8_t *data, size_t length) {
  std::array<uint32_t, 8> hash = kInitial;

  // Whole blocks
  size_t done = 0;
  for (; length - done >= kShaBlockBytes; done += kShaBlockBytes) compress(hash, data + done);

  // Padding, Secure Hash Standard section 5.1.1
  std::array<uint8_t, 2 * kShaBlockBytes> tail{};
  size_t rest = length - done;
  for (size_t i = 0; i < rest; i++) tail[i] = data[done + i];
  tail[rest] = 0x80;
  size_t tail_bytes = rest + 9 <= kShaBlockBytes ? kShaBlockBytes : 2 * kShaBlockBytes;
  uint64_t bits = uint64_t(length) * 8;
  for (unsigned i = 0; i < 8; i++) tail[tail_bytes - 1 - i] = uint8_t(bits >> (8 * i));
  for (size_t offset = 0; offset < tail_bytes; offset += kShaBlockBytes)
    compress(hash, tail.data() + offset);

  Digest digest;
  for (unsigned i = 0; i < 8; i++) store_word(digest.data() + 4 * i, hash[i]);
  return digest;
}

Digest sha256(const std::vector<uint8_t> &data) { return sha256(data.data(), data.size()); }

// Keyed-Hash Message Authentication Code (HMAC), section 4
Digest hmac_sha256(const std::vector<uint8_t> &key, const uint8_t *data, size_t length) {
  std::vector<uint8_t> padded(key);
  if (padded.size() > kShaBlockBytes) {
    Digest hashed = sha256(padded);
    padded.assign(hashed.begin(), hashed.end());
  }
  padded.resize(kShaBlockBytes, 0);

  std::vector<uint8_t> inner(kShaBlockBytes), outer(kShaBlockBytes);
  for (unsigned i = 0; i < kShaBlockBytes; i++) {
    inner[i] = padded[i] ^ 0x36;
    outer[i] = padded[i] ^ 0x5c;
  }

  inner.insert(inner.end(), data, data + length);
  Digest inner_digest = sha256(inner);
  outer.insert(outer.end(), inner_digest.begin(), inner_digest.end());
  return sha256(outer);
}

Digest hmac_sha256(const AuthKey &key, const uint8_t *data, size_t length) {
  return hmac_sha256(std::vector<uint8_t>(key.begin(), key.end()), data, length);
}

Digest hmac_sha256(const AuthKey &key, const std::vector<uint8_t> &data) {
  return hmac_sha256(key, data.data(), data.size());
}

std::vector<uint8_t> auth_message(uint32_t version, uint32_t crc, const uint8_t *table) {
  std::vector<uint8_t> message(kShaBlockBytes + kAuthTableBytes, 0);
  store_word(message.data(), kAuthFormat);
  store_word(message.data() + 4, version);
  store_word(message.data() + 8, crc);
  for (unsigned i = 0; i < kAuthTableBytes; i++) message[kShaBlockBytes + i] = table[i];
  return message;
}

Digest auth_tag(const AuthKey &key, uint32_t version, uint32_t crc, const uint8_t *table) {
  return hmac_sha256(key, auth_message(version, crc, table));
}

uint32_t digest_word(const Digest &digest, unsigned k) { return load_word(digest.data() + 4 * k); }

}  // namespace alb
