// CRC-32C (Castagnoli), reflected, table driven

#pragma once

#include <cstddef>
#include <cstdint>

namespace bza {

inline uint32_t crc32c_update(uint32_t crc, const uint8_t* data, size_t length) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t i = 0; i < 256; i++) {
      uint32_t value = i;
      for (int bit = 0; bit < 8; bit++) value = (value & 1) ? (value >> 1) ^ 0x82F63B78u : value >> 1;
      table[i] = value;
    }
    ready = true;
  }
  for (size_t i = 0; i < length; i++) crc = table[(crc ^ data[i]) & 0xFF] ^ (crc >> 8);
  return crc;
}

// Compute the CRC with initial value and final XOR of all ones
inline uint32_t crc32c(const uint8_t* data, size_t length) {
  return crc32c_update(0xFFFFFFFFu, data, length) ^ 0xFFFFFFFFu;
}

}  // namespace bza
