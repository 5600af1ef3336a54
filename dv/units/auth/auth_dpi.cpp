#include <cstdint>

#include "alb_model_auth.h"

namespace {

alb::AuthKey key{};
uint8_t table[alb::kAuthTableBytes] = {};
alb::Digest tag{};

}  // namespace

extern "C" {

// Key word k holds key bytes 4k..4k+3, the first in bits 31:24
void auth_dpi_key(int index, int word) {
  unsigned base = 4 * (static_cast<unsigned>(index) & 7);
  for (unsigned b = 0; b < 4; b++) key[base + b] = static_cast<uint8_t>(static_cast<uint32_t>(word) >> (24 - 8 * b));
}

void auth_dpi_entry(int index, int value) {
  table[static_cast<unsigned>(index) % alb::kAuthTableBytes] = static_cast<uint8_t>(value);
}

void auth_dpi_compute(int version, int crc) {
  tag = alb::auth_tag(key, static_cast<uint32_t>(version), static_cast<uint32_t>(crc), table);
}

int auth_dpi_tag(int index) { return static_cast<int>(alb::digest_word(tag, static_cast<unsigned>(index) & 7)); }

}
