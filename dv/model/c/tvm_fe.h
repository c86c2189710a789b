/* Tarvisio-KWS front-end reference model (PCM to INT8 log-mel features) */
#ifndef TVM_FE_H
#define TVM_FE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TVM_FE_CHANNELS 2
#define TVM_FE_BANDS 40
#define TVM_FE_HOP 256
#define TVM_FE_WINDOW 512
#define TVM_FE_BINS 257
#define TVM_FE_TAB_DEPTH 512

typedef struct tvm_fe tvm_fe;

/* Intermediate values of the last frame, to locate a mismatch inside the front end */
typedef struct {
  int exponent[TVM_FE_CHANNELS];
  int32_t window_re[TVM_FE_WINDOW];
  int32_t window_im[TVM_FE_WINDOW];
  int32_t bin_re[TVM_FE_CHANNELS][TVM_FE_BINS];
  int32_t bin_im[TVM_FE_CHANNELS][TVM_FE_BINS];
  uint64_t band[TVM_FE_CHANNELS][TVM_FE_BANDS];
} tvm_fe_detail;

typedef struct {
  uint32_t hop;
  int8_t feature[TVM_FE_CHANNELS][TVM_FE_BANDS];
} tvm_fe_frame;

tvm_fe *tvm_fe_new(void);
void tvm_fe_free(tvm_fe *fe);

/* Block reset: registers to reset values, rings and running means cleared */
void tvm_fe_reset(tvm_fe *fe);

/* Register write at its APB byte offset; offsets outside the front end are ignored */
void tvm_fe_write_reg(tvm_fe *fe, uint32_t offset, uint32_t value);

/* Register read; a MEL_TAB_DATA read advances MEL_TAB_ADDR like the block does */
uint32_t tvm_fe_read_reg(tvm_fe *fe, uint32_t offset);

/* One accepted PCM beat. Returns 1 and fills frame when the beat completes a hop. */
int tvm_fe_push(tvm_fe *fe, int16_t ch0, int16_t ch1, tvm_fe_frame *frame);

const tvm_fe_detail *tvm_fe_last_detail(const tvm_fe *fe);

/* Pipeline pieces, for unit checks */

/* 512-point FFT of one windowed frame, Z in natural bin order */
void tvm_fe_fft(const int32_t in_re[TVM_FE_WINDOW], const int32_t in_im[TVM_FE_WINDOW],
                int32_t z_re[TVM_FE_WINDOW], int32_t z_im[TVM_FE_WINDOW]);

/* Two-channel split of Z into 2 X0[k] and 2 X1[k], k = 0..256 */
void tvm_fe_split(const int32_t z_re[TVM_FE_WINDOW], const int32_t z_im[TVM_FE_WINDOW],
                  int32_t re0[TVM_FE_BINS], int32_t im0[TVM_FE_BINS], int32_t re1[TVM_FE_BINS],
                  int32_t im1[TVM_FE_BINS]);

/* Pipeline values seen outside their specified widths since the program started */
unsigned long tvm_fe_fft_width_violations(void);

/* Twiddle table entry B_1(index) for stage 1 or B_2(index) for stage 2 */
void tvm_fe_twiddle(int stage, int index, int32_t *re, int32_t *im);

/* Q10 log2 of a band value, before the block exponent comes off */
int32_t tvm_fe_log2(uint64_t value);

#ifdef __cplusplus
}
#endif

#endif
