// CRC-32 by table and bit by bit over the same buffer
#include "lib.h"

static uint32_t table[256];
static uint8_t buffer[512];

static uint32_t crc_bitwise(const uint8_t *data, int length)
{
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1));
    }
  }
  return ~crc;
}

static uint32_t crc_table(const uint8_t *data, int length)
{
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < length; i++) {
    crc = table[(crc ^ data[i]) & 0xff] ^ (crc >> 8);
  }
  return ~crc;
}

int main(void)
{
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int bit = 0; bit < 8; bit++) {
      c = (c & 1) ? 0xedb88320u ^ (c >> 1) : c >> 1;
    }
    table[i] = c;
  }
  for (int i = 0; i < (int)sizeof(buffer); i++) {
    buffer[i] = (uint8_t)(i * 7 + (i >> 3));
  }
  uint32_t a = crc_bitwise(buffer, sizeof(buffer));
  uint32_t b = crc_table(buffer, sizeof(buffer));
  check(a == b, 2);
  const uint8_t text[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  check(crc_table(text, 9) == 0xcbf43926u, 3);
  printf_lite("crc %x\n", a);
  return 0;
}
