#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Bitwise reflected CRC-32 (IEEE 802.3), one byte, no init or final XOR. */
uint32_t tb_crc32_byte(uint32_t crc, uint8_t byte) {
  crc ^= byte;
  for (int bit = 0; bit < 8; bit++) {
    crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
  }
  return crc;
}

#ifdef __cplusplus
}
#endif
