#include <stdint.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

// zlib's crc32 carried on by one stream word, bytes from bits 7:0 up
uint32_t tb_crc32_word(uint32_t crc, uint32_t word) {
  unsigned char bytes[4];
  bytes[0] = (unsigned char)(word & 0xffu);
  bytes[1] = (unsigned char)((word >> 8) & 0xffu);
  bytes[2] = (unsigned char)((word >> 16) & 0xffu);
  bytes[3] = (unsigned char)((word >> 24) & 0xffu);
  return (uint32_t)crc32((uLong)crc, bytes, 4u);
}

#ifdef __cplusplus
}
#endif
