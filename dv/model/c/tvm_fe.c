/* Tarvisio-KWS front-end reference model */

#include "tvm_fe.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define REG_CTRL 0x004u
#define REG_PREEMPH 0x008u
#define REG_HOP 0x050u
#define REG_MEL_FLOOR 0x060u
#define REG_MEL_CTRL 0x064u
#define REG_MEL_SCALE 0x068u
#define REG_MEL_TAB_ADDR 0x070u
#define REG_MEL_TAB_DATA 0x074u

#define CTRL_RUN 1u
#define CTRL_PREEMPH_EN 2u

struct tvm_fe {
  /* Registers */
  uint32_t ctrl;
  uint32_t preemph;
  uint32_t mel_floor;
  uint32_t mel_ctrl;
  uint32_t mel_scale;
  uint32_t tab_addr;
  uint32_t table[TVM_FE_TAB_DEPTH];

  /* Ingress and sample ring */
  int32_t x_prev[TVM_FE_CHANNELS];
  uint32_t samples;
  int32_t y[TVM_FE_CHANNELS][TVM_FE_WINDOW];
  int32_t peak[TVM_FE_CHANNELS];
  int32_t peak_prev[TVM_FE_CHANNELS];
  uint32_t hop;

  /* Running means, Q18 log2 */
  int64_t mean[TVM_FE_CHANNELS][TVM_FE_BANDS];
  int mean_valid;

  tvm_fe_detail detail;
};

/* Shared helpers */

static int64_t round_shift(int64_t value, int shift)
{
  if (shift <= 0)
    return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
  return value < low ? low : value > high ? high : value;
}

static int bit_length(uint64_t value)
{
  int bits = 0;
  while (value) {
    bits++;
    value >>= 1;
  }
  return bits;
}

/* Hann table */

static int32_t hann[TVM_FE_WINDOW];

static void hann_init(void)
{
  if (hann[128])
    return;
  for (int i = 0; i <= TVM_FE_WINDOW / 2; i++)
    hann[i] = (int32_t)floor(65536.0 * (0.5 - 0.5 * cos(2.0 * M_PI * i / TVM_FE_WINDOW)) + 0.5);
  for (int i = TVM_FE_WINDOW / 2 + 1; i < TVM_FE_WINDOW; i++)
    hann[i] = hann[TVM_FE_WINDOW - i];
}

/* Model lifetime and registers */

tvm_fe *tvm_fe_new(void)
{
  tvm_fe *fe = (tvm_fe *)calloc(1, sizeof *fe);
  hann_init();
  tvm_fe_reset(fe);
  return fe;
}

void tvm_fe_free(tvm_fe *fe)
{
  free(fe);
}

void tvm_fe_reset(tvm_fe *fe)
{
  /* The mel table is a RAM and keeps its contents */
  uint32_t table[TVM_FE_TAB_DEPTH];
  memcpy(table, fe->table, sizeof table);
  memset(fe, 0, sizeof *fe);
  memcpy(fe->table, table, sizeof table);
}

void tvm_fe_write_reg(tvm_fe *fe, uint32_t offset, uint32_t value)
{
  switch (offset) {
  case REG_CTRL:
    fe->ctrl = value;
    break;
  case REG_PREEMPH:
    fe->preemph = value;
    break;
  case REG_MEL_FLOOR:
    fe->mel_floor = value;
    break;
  case REG_MEL_CTRL:
    fe->mel_ctrl = value;
    break;
  case REG_MEL_SCALE:
    fe->mel_scale = value;
    break;
  case REG_MEL_TAB_ADDR:
    fe->tab_addr = value % TVM_FE_TAB_DEPTH;
    break;
  case REG_MEL_TAB_DATA:
    if (!(fe->ctrl & CTRL_RUN)) {
      fe->table[fe->tab_addr] = value;
      fe->tab_addr = (fe->tab_addr + 1) % TVM_FE_TAB_DEPTH;
    }
    break;
  default:
    break;
  }
}

uint32_t tvm_fe_read_reg(tvm_fe *fe, uint32_t offset)
{
  uint32_t value;
  switch (offset) {
  case REG_CTRL:
    return fe->ctrl;
  case REG_PREEMPH:
    return fe->preemph;
  case REG_HOP:
    return fe->hop;
  case REG_MEL_FLOOR:
    return fe->mel_floor;
  case REG_MEL_CTRL:
    return fe->mel_ctrl;
  case REG_MEL_SCALE:
    return fe->mel_scale;
  case REG_MEL_TAB_ADDR:
    return fe->tab_addr;
  case REG_MEL_TAB_DATA:
    if (fe->ctrl & CTRL_RUN)
      return 0;
    value = fe->table[fe->tab_addr];
    fe->tab_addr = (fe->tab_addr + 1) % TVM_FE_TAB_DEPTH;
    return value;
  default:
    return 0;
  }
}

/* Pre-emphasis */

static int32_t preemphasis(const tvm_fe *fe, int channel, int32_t x)
{
  int64_t a = fe->preemph & 0xFFFFu;
  int64_t r = ((a * fe->x_prev[channel]) + (1 << 14)) >> 15;
  if (!(fe->ctrl & CTRL_PREEMPH_EN))
    return x;
  return (int32_t)clamp64(x - r, -65536, 65535);
}

/* Window: block exponent and Hann, in FFT input order */

static void window(const tvm_fe *fe, int32_t re[TVM_FE_WINDOW], int32_t im[TVM_FE_WINDOW],
                   int exponent[TVM_FE_CHANNELS])
{
  int32_t *out[TVM_FE_CHANNELS] = {re, im};

  for (int c = 0; c < TVM_FE_CHANNELS; c++) {
    int32_t peak = fe->peak[c] > fe->peak_prev[c] ? fe->peak[c] : fe->peak_prev[c];
    int e = (int)clamp64(16 - bit_length((uint64_t)peak), 0, 15);
    exponent[c] = e;
    for (int i = 0; i < TVM_FE_WINDOW; i++) {
      /* y[] holds the last 512 samples, oldest first once the hop completes */
      int64_t s = (int64_t)fe->y[c][(fe->samples + i) % TVM_FE_WINDOW] * ((int64_t)1 << e);
      out[c][i] = (int32_t)((s * hann[i] + (1 << 14)) >> 15);
    }
  }
}

/* FFT */

#define ROTATOR_RE 169
#define ROTATOR_IM 70

typedef struct {
  int64_t re;
  int64_t im;
} complex_int;

static complex_int twiddle512[128];
static complex_int twiddle64[16];

static complex_int cmul(complex_int a, complex_int b)
{
  complex_int r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  return r;
}

static complex_int minus_j(complex_int a)
{
  complex_int r = {a.im, -a.re};
  return r;
}

static complex_int round_complex(complex_int a, int shift)
{
  complex_int r = {round_shift(a.re, shift), round_shift(a.im, shift)};
  return r;
}

static void twiddle_init(void)
{
  double g_re = ROTATOR_RE, g_im = ROTATOR_IM;
  double g2_re = g_re * g_re - g_im * g_im, g2_im = 2 * g_re * g_im;

  if (twiddle512[0].re)
    return;
  for (int r = 0; r < 128; r++) {
    /* 2^24 exp(-2 pi j r / 512) / g */
    double angle = -2.0 * M_PI * r / 512.0;
    double c = cos(angle) * 16777216.0, s = sin(angle) * 16777216.0;
    double norm = g_re * g_re + g_im * g_im;
    twiddle512[r].re = (int64_t)floor((c * g_re + s * g_im) / norm + 0.5);
    twiddle512[r].im = (int64_t)floor((s * g_re - c * g_im) / norm + 0.5);
  }
  for (int r = 0; r < 16; r++) {
    /* 2^32 exp(-2 pi j r / 64) / g^2 */
    double angle = -2.0 * M_PI * r / 64.0;
    double c = cos(angle) * 4294967296.0, s = sin(angle) * 4294967296.0;
    double norm = g2_re * g2_re + g2_im * g2_im;
    twiddle64[r].re = (int64_t)floor((c * g2_re + s * g2_im) / norm + 0.5);
    twiddle64[r].im = (int64_t)floor((s * g2_re - c * g2_im) / norm + 0.5);
  }
}

static complex_int twiddle(int stage, int exponent)
{
  complex_int t;
  int quarter;
  if (stage == 1) {
    t = twiddle512[exponent & 127];
    quarter = exponent >> 7;
  } else {
    t = twiddle64[exponent & 15];
    quarter = exponent >> 4;
  }
  for (int i = 0; i < (quarter & 3); i++)
    t = minus_j(t);
  return t;
}

static int bit(int value, int position)
{
  return (value >> position) & 1;
}

/* Width check of every pipeline point against the widths the block is built with */

static unsigned long width_violations;

static void check_width(const complex_int d[TVM_FE_WINDOW], int bits)
{
  int64_t high = ((int64_t)1 << (bits - 1)) - 1, low = -high - 1;
  for (int p = 0; p < TVM_FE_WINDOW; p++)
    if (d[p].re < low || d[p].re > high || d[p].im < low || d[p].im > high)
      width_violations++;
}

unsigned long tvm_fe_fft_width_violations(void)
{
  return width_violations;
}

static void butterfly(complex_int d[TVM_FE_WINDOW], int position)
{
  int span = 1 << position;
  for (int p = 0; p < TVM_FE_WINDOW; p++) {
    if (p & span)
      continue;
    complex_int a = d[p], b = d[p + span];
    d[p].re = a.re + b.re;
    d[p].im = a.im + b.im;
    d[p + span].re = a.re - b.re;
    d[p + span].im = a.im - b.im;
  }
}

static int reverse_bits(int value, int bits)
{
  int result = 0;
  for (int i = 0; i < bits; i++)
    result |= bit(value, i) << (bits - 1 - i);
  return result;
}

void tvm_fe_twiddle(int stage, int index, int32_t *re, int32_t *im)
{
  twiddle_init();
  complex_int t = stage == 1 ? twiddle512[index & 127] : twiddle64[index & 15];
  *re = (int32_t)t.re;
  *im = (int32_t)t.im;
}

void tvm_fe_fft(const int32_t in_re[TVM_FE_WINDOW], const int32_t in_im[TVM_FE_WINDOW],
                int32_t z_re[TVM_FE_WINDOW], int32_t z_im[TVM_FE_WINDOW])
{
  const complex_int g = {ROTATOR_RE, ROTATOR_IM};
  const complex_int g_conj = {ROTATOR_RE, -ROTATOR_IM};
  complex_int d[TVM_FE_WINDOW];

  twiddle_init();
  for (int p = 0; p < TVM_FE_WINDOW; p++) {
    d[p].re = in_re[p];
    d[p].im = in_im[p];
  }

  for (int stage = 1; stage <= 3; stage++) {
    int h = 11 - 3 * stage, m = h - 1, l = h - 2;
    int wide = stage > 1;

    check_width(d, 18 + wide);
    butterfly(d, h);
    check_width(d, 19 + wide);

    for (int p = 0; p < TVM_FE_WINDOW; p++)
      if (bit(p, h) && bit(p, m))
        d[p] = minus_j(d[p]);

    butterfly(d, m);
    check_width(d, 20 + wide);

    /* Rotator: g for p_l = 0, otherwise g, conj g, -j g or -j conj g by (p_h, p_m) */
    for (int p = 0; p < TVM_FE_WINDOW; p++) {
      complex_int factor = g;
      if (bit(p, l)) {
        factor = bit(p, h) ? g_conj : g;
        if (bit(p, m))
          factor = minus_j(factor);
      }
      d[p] = cmul(d[p], factor);
    }
    check_width(d, 28 + wide);
    for (int p = 0; p < TVM_FE_WINDOW; p++)
      d[p] = round_complex(d[p], 10);
    check_width(d, 18 + wide);

    butterfly(d, l);
    check_width(d, 19 + wide);

    if (stage < 3) {
      for (int p = 0; p < TVM_FE_WINDOW; p++) {
        int exponent;
        if (stage == 1)
          exponent = (p % 64) * (bit(p, 8) + 2 * bit(p, 7) + 4 * bit(p, 6));
        else
          exponent = (p % 8) * (bit(p, 5) + 2 * bit(p, 4) + 4 * bit(p, 3));
        d[p] = round_complex(cmul(d[p], twiddle(stage, exponent)), 17);
      }
      check_width(d, 19);
    }
  }

  for (int p = 0; p < TVM_FE_WINDOW; p++) {
    int k = reverse_bits(p, 9);
    z_re[k] = (int32_t)d[p].re;
    z_im[k] = (int32_t)d[p].im;
  }
}

void tvm_fe_split(const int32_t z_re[TVM_FE_WINDOW], const int32_t z_im[TVM_FE_WINDOW],
                  int32_t re0[TVM_FE_BINS], int32_t im0[TVM_FE_BINS], int32_t re1[TVM_FE_BINS],
                  int32_t im1[TVM_FE_BINS])
{
  for (int k = 0; k < TVM_FE_BINS; k++) {
    int mirror = (TVM_FE_WINDOW - k) % TVM_FE_WINDOW;
    re0[k] = z_re[k] + z_re[mirror];
    im0[k] = z_im[k] - z_im[mirror];
    re1[k] = z_im[k] + z_im[mirror];
    im1[k] = z_re[mirror] - z_re[k];
  }
}

/* Log2 table */

static int32_t log2_table[256];

static void log2_init(void)
{
  if (log2_table[0])
    return;
  for (int i = 0; i < 256; i++)
    log2_table[i] = (int32_t)floor(1024.0 * log2(1.0 + (2.0 * i + 1.0) / 512.0) + 0.5);
}

int32_t tvm_fe_log2(uint64_t value)
{
  uint64_t v = value ? value : 1;
  int p = bit_length(v) - 1;
  int index = (int)((p >= 8 ? v >> (p - 8) : v << (8 - p)) - 256);
  log2_init();
  return 1024 * p + log2_table[index];
}

/* Mel bands */

static void band_power(const tvm_fe *fe, const int32_t re[TVM_FE_BINS],
                       const int32_t im[TVM_FE_BINS], uint64_t band[TVM_FE_BANDS])
{
  uint32_t length = fe->mel_ctrl & 0x3FFu;
  uint32_t last_bin = 0;

  if (length > TVM_FE_TAB_DEPTH)
    length = TVM_FE_TAB_DEPTH;
  memset(band, 0, TVM_FE_BANDS * sizeof band[0]);

  for (uint32_t j = 0; j < length; j++) {
    uint32_t entry = fe->table[j];
    uint32_t bin = entry & 0x1FFu;
    uint32_t index = (entry >> 9) & 0x3Fu;
    uint64_t weight = entry >> 16;

    if (bin >= TVM_FE_BINS)
      break;
    if (bin < last_bin)
      continue;
    last_bin = bin;
    if (index >= TVM_FE_BANDS)
      continue;
    uint64_t power = (uint64_t)((int64_t)re[bin] * re[bin]) + (uint64_t)((int64_t)im[bin] * im[bin]);
    band[index] += (power * weight) >> 15;
  }
}

static int8_t feature(tvm_fe *fe, int channel, int index, uint64_t accumulator, int exponent)
{
  uint64_t floor_value = (uint64_t)fe->mel_floor << (2 * exponent);
  int64_t f = tvm_fe_log2(accumulator + floor_value) - 2048 * exponent;
  int64_t x = 256 * f;
  int shift = (fe->mel_ctrl >> 16) & 0xF;
  int normalize = (fe->mel_ctrl >> 20) & 1;
  int64_t offset = (fe->mel_ctrl >> 24) & 0xFF;
  int64_t scale = fe->mel_scale & 0xFFFFu;
  int scale_shift = (fe->mel_scale >> 16) & 0x1F;

  int64_t m = fe->mean_valid ? fe->mean[channel][index] : x;
  int64_t d = x - m;
  fe->mean[channel][index] = m + (d >> shift);
  int64_t g = normalize ? d : x - (offset << 18);

  return (int8_t)clamp64(round_shift(g * scale, scale_shift), -128, 127);
}

/* One frame from the window to the features */

static void frame_features(tvm_fe *fe, tvm_fe_frame *frame)
{
  tvm_fe_detail *detail = &fe->detail;
  int32_t z_re[TVM_FE_WINDOW], z_im[TVM_FE_WINDOW];

  window(fe, detail->window_re, detail->window_im, detail->exponent);
  tvm_fe_fft(detail->window_re, detail->window_im, z_re, z_im);
  tvm_fe_split(z_re, z_im, detail->bin_re[0], detail->bin_im[0], detail->bin_re[1],
               detail->bin_im[1]);
  for (int c = 0; c < TVM_FE_CHANNELS; c++)
    band_power(fe, detail->bin_re[c], detail->bin_im[c], detail->band[c]);

  for (int c = 0; c < TVM_FE_CHANNELS; c++)
    for (int b = 0; b < TVM_FE_BANDS; b++)
      frame->feature[c][b] = feature(fe, c, b, detail->band[c][b], detail->exponent[c]);
  fe->mean_valid = 1;

  fe->hop++;
  frame->hop = fe->hop;
}

const tvm_fe_detail *tvm_fe_last_detail(const tvm_fe *fe)
{
  return &fe->detail;
}

int tvm_fe_push(tvm_fe *fe, int16_t ch0, int16_t ch1, tvm_fe_frame *frame)
{
  int32_t x[TVM_FE_CHANNELS] = {ch0, ch1};

  for (int c = 0; c < TVM_FE_CHANNELS; c++) {
    int32_t y = preemphasis(fe, c, x[c]);
    int32_t magnitude = y < 0 ? -y : y;
    fe->x_prev[c] = x[c];
    fe->y[c][fe->samples % TVM_FE_WINDOW] = y;
    if (magnitude > fe->peak[c])
      fe->peak[c] = magnitude;
  }
  fe->samples++;
  if (fe->samples % TVM_FE_HOP)
    return 0;

  frame_features(fe, frame);
  for (int c = 0; c < TVM_FE_CHANNELS; c++) {
    fe->peak_prev[c] = fe->peak[c];
    fe->peak[c] = 0;
  }
  return 1;
}
