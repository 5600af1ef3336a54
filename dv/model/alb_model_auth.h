#ifndef ALB_MODEL_AUTH_H
#define ALB_MODEL_AUTH_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace alb {

// HASH CONSTANTS
constexpr unsigned kShaBlockBytes = 64;
constexpr unsigned kShaDigestBytes = 32;
constexpr unsigned kAuthKeyBytes = 32;
constexpr unsigned kAuthTableBytes = 4096;
constexpr uint32_t kAuthFormat = 0x414C4254;  // "ALBT", header word 0

using Digest = std::array<uint8_t, kShaDigestBytes>;
using AuthKey = std::array<uint8_t, kAuthKeyBytes>;

// SHA-256 and HMAC-SHA-256 with a key of any length
Digest sha256(const uint8_t *data, size_t length);
Digest sha256(const std::vector<uint8_t> &data);
Digest hmac_sha256(const std::vector<uint8_t> &key, const uint8_t *data, size_t length);
Digest hmac_sha256(const AuthKey &key, const uint8_t *data, size_t length);
Digest hmac_sha256(const AuthKey &key, const std::vector<uint8_t> &data);

// Message of a patch table: header block, then the table bytes in index order
std::vector<uint8_t> auth_message(uint32_t version, uint32_t crc, const uint8_t *table);
Digest auth_tag(const AuthKey &key, uint32_t version, uint32_t crc, const uint8_t *table);

// Tag word k as PATCH_TAGk holds it (digest bytes 4k..4k+3, first byte in bits 31:24)
uint32_t digest_word(const Digest &digest, unsigned k);

// Known-answer check against the vectors of one seed, which Python writes when called.
// Returns the number of failed checks, and counts a script that does not run as a failure.
int auth_known_answers(unsigned seed, std::string &report);

}  // namespace alb

#endif
