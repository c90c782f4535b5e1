#include <cstdint>
#include <zlib.h>

// zlib crc32 of one stream word, bytes taken least significant first
extern "C" uint32_t zlib_crc32_word(uint32_t crc, uint32_t word) {
  unsigned char bytes[4];
  for (int index = 0; index < 4; index++) {
    bytes[index] = static_cast<unsigned char>(word >> (8 * index));
  }
  return static_cast<uint32_t>(crc32(static_cast<uLong>(crc), bytes, 4));
}
