// tv_fft widths, shifts and pipeline offsets
// Every tv_fft module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Data widths
localparam integer TV_FFT_DATA_W = 19;
localparam integer TV_FFT_ROT1_W = 18;
localparam integer TV_FFT_ROT_W = 19;
localparam integer TV_FFT_Z_W = 20;
localparam integer TV_FFT_SPLIT_W = 21;
localparam integer TV_FFT_TW_W = 18;

// Rounding shifts
localparam integer TV_FFT_ROT_SHIFT = 10;
localparam integer TV_FFT_TW_SHIFT = 17;

// Cycles through a stage: delays D, D/2 and D/4, three butterfly registers,
// the -j register and the two rotator cycles
localparam integer TV_FFT_LAT_STAGE1 = 256 + 128 + 64 + 6;
localparam integer TV_FFT_LAT_STAGE2 = 32 + 16 + 8 + 6;
localparam integer TV_FFT_LAT_STAGE3 = 4 + 2 + 1 + 6;
localparam integer TV_FFT_LAT_TWIDDLE = 2;

// Offsets from the stage 1 input count
localparam integer TV_FFT_OFS_TW1 = TV_FFT_LAT_STAGE1;
localparam integer TV_FFT_OFS_STAGE2 = TV_FFT_OFS_TW1 + TV_FFT_LAT_TWIDDLE;
localparam integer TV_FFT_OFS_TW2 = TV_FFT_OFS_STAGE2 + TV_FFT_LAT_STAGE2;
localparam integer TV_FFT_OFS_STAGE3 = TV_FFT_OFS_TW2 + TV_FFT_LAT_TWIDDLE;
localparam integer TV_FFT_OFS_Z = TV_FFT_OFS_STAGE3 + TV_FFT_LAT_STAGE3;
localparam integer TV_FFT_OFS_END = TV_FFT_OFS_Z + 511;

// Frame control
localparam integer TV_FFT_COUNT_W = 11;
localparam integer TV_FFT_OUT_DEPTH = 8;
localparam integer TV_FFT_OUT_ADDR_W = 3;
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDPARAM */
