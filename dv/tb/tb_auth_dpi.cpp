#include <array>
#include <cstdint>

#include "alb_model_auth.h"

namespace {

alb::AuthKey staged_key{};
std::array<uint8_t, alb::kAuthTableBytes> staged_table{};
alb::Digest staged_tag{};
uint32_t staged_version = 0, staged_crc = 0;
bool staged_fresh = false;

}  // namespace

// Key word k holds key bytes 4k..4k+3, byte 4k in bits 31:24, as i_auth_key[255-32k -: 32].
extern "C" void tb_auth_key_word(int k, int word) {
  for (int b = 0; b < 4; b++) staged_key[4 * k + b] = uint8_t(uint32_t(word) >> (24 - 8 * b));
  staged_fresh = false;
}

extern "C" void tb_auth_table_byte(int index, int value) {
  staged_table[unsigned(index) % alb::kAuthTableBytes] = uint8_t(value);
  staged_fresh = false;
}

// Word k of the tag of the staged key and table under the given header, as PATCH_TAGk holds it
extern "C" int tb_auth_tag_word(int version, int crc, int k) {
  if (!staged_fresh || staged_version != uint32_t(version) || staged_crc != uint32_t(crc)) {
    staged_tag = alb::auth_tag(staged_key, uint32_t(version), uint32_t(crc), staged_table.data());
    staged_version = uint32_t(version);
    staged_crc = uint32_t(crc);
    staged_fresh = true;
  }
  return int(alb::digest_word(staged_tag, unsigned(k) % 8));
}
