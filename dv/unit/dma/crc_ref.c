/* Table-driven CRC-32 (IEEE 802.3) for the DMA testbench, fed a byte at a time */
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t table[256];
static int table_ready;
static uint32_t state;

static void build_table(void)
{
  for (uint32_t n = 0; n < 256; n++) {
    uint32_t c = n;
    for (int k = 0; k < 8; k++)
      c = (c & 1u) ? (0xEDB88320u ^ (c >> 1)) : (c >> 1);
    table[n] = c;
  }
  table_ready = 1;
}

void tb_crc_reset(void)
{
  if (!table_ready)
    build_table();
  state = 0xFFFFFFFFu;
}

void tb_crc_byte(int value)
{
  state = table[(state ^ (uint32_t)value) & 0xFFu] ^ (state >> 8);
}

unsigned int tb_crc_value(void)
{
  return state ^ 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
