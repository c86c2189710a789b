// tv_wdec local sizes

// Each module that includes this file uses only some of the fields, so the
// unused-parameter warning is switched off for this file alone.
/* verilator lint_off UNUSEDPARAM */

// Prefetch FIFO of slot words and its epoch tag
localparam integer TV_WDEC_WFIFO_DEPTH = 4;
localparam integer TV_WDEC_WFIFO_ADDR_W = 2;
localparam integer TV_WDEC_EPOCH_W = 2;

// Weight FIFO between the decoder and the term output
localparam integer TV_WDEC_TFIFO_DEPTH = 16;
localparam integer TV_WDEC_TFIFO_ADDR_W = 4;

// Step queue between the digit stages and the drop stage: a window of
// flops in front of two RAM banks, which hold the even and the odd entries.
// The decoder counts its credit against the banks alone, so they can never
// overflow however the steps split between them and the window.
localparam integer TV_WDEC_SQ_WINDOW = 8;
localparam integer TV_WDEC_SQ_WINDOW_W = 3;
localparam integer TV_WDEC_SQ_BANK_DEPTH = 512;
localparam integer TV_WDEC_SQ_BANK_ADDR_W = 9;
localparam integer TV_WDEC_SQ_LEVEL_W = 11;
localparam integer TV_WDEC_SQ_SPACE = 2 * TV_WDEC_SQ_BANK_DEPTH;

// Step queue entry fields: the one or two weights that a step or a pair
// places, and the pass end
localparam integer TV_WDEC_S_WEIGHT1 = 0;
localparam integer TV_WDEC_S_WEIGHT2 = 1;
localparam integer TV_WDEC_S_END = 2;
localparam integer TV_WDEC_S_ERR = 3;
localparam integer TV_WDEC_S_VALUE1 = 4;
localparam integer TV_WDEC_S_VALUE2 = 8;
localparam integer TV_WDEC_S_OC1 = 12;
localparam integer TV_WDEC_S_OC2 = 20;
localparam integer TV_WDEC_S_IC1 = 28;
localparam integer TV_WDEC_S_IC2 = 36;
localparam integer TV_WDEC_S_TAP1 = 44;
localparam integer TV_WDEC_S_TAP2 = 49;
localparam integer TV_WDEC_S_W = 54;

// Pass records of the drop stage
localparam integer TV_WDEC_RECORDS = 4;
localparam integer TV_WDEC_REC_W = 2;

// Stream entries
localparam integer TV_WDEC_ENTRY_W = 8;
localparam integer TV_WDEC_ENTRIES = 32;
localparam integer TV_WDEC_PTR_W = 5;

// Largest amount a digit stage adds (a pair moves by at most 63 before its
// second weight) and the multiple tables behind it. The tables go to 64
// because radix one passes a carry of 63 plus the step.
localparam integer TV_WDEC_SKIP_W = 6;
localparam integer TV_WDEC_CARRY_W = 7;
localparam integer TV_WDEC_MULTS = 64;
localparam integer TV_WDEC_TAP_SUM_W = 7;
localparam integer TV_WDEC_IC_SUM_W = 9;

// Output channel digit, wide enough to overshoot OUT_CH by one step
localparam integer TV_WDEC_OC_W = 10;

// Index of a stream's last slot word counted from its first, over the whole
// W_OFFSET + W_BYTES range
localparam integer TV_WDEC_SPAN_W = 12;

// Dense mode groups of 64 outputs
localparam integer TV_WDEC_GROUP_W = 2;

// Weight FIFO entry fields
localparam integer TV_WDEC_E_EOP_EMPTY = 0;
localparam integer TV_WDEC_E_EOP = 9;
localparam integer TV_WDEC_E_EMPTY = 10;
localparam integer TV_WDEC_E_LAST = 19;
localparam integer TV_WDEC_E_FIRST = 20;
localparam integer TV_WDEC_E_TAP = 21;
localparam integer TV_WDEC_E_IC = 26;
localparam integer TV_WDEC_E_OC = 34;
localparam integer TV_WDEC_E_VALUE = 42;
localparam integer TV_WDEC_E_WEIGHT = 46;
localparam integer TV_WDEC_E_ERR = 47;
localparam integer TV_WDEC_E_W = 48;

// INT8 dense elements waiting for their four term cycles, and the fields of
// one entry: up to 64 weight bytes, the element and its group
localparam integer TV_WDEC_D8_DEPTH = 4;
localparam integer TV_WDEC_D8_ADDR_W = 2;
localparam integer TV_WDEC_D8_WEIGHTS_W = 512;
localparam integer TV_WDEC_D8_E_IDX = 512;
localparam integer TV_WDEC_D8_E_H = 520;
localparam integer TV_WDEC_D8_E_FIRST = 521;
localparam integer TV_WDEC_D8_E_LAST = 522;
localparam integer TV_WDEC_D8_E_END = 523;
localparam integer TV_WDEC_D8_E_GROUP = 524;
localparam integer TV_WDEC_D8_E_W = 526;

// Element sequence of an INT8 pass (x then h) and its walk states
localparam integer TV_WDEC_SEQ_W = 10;
localparam [1:0] TV_WDEC_WALK_IDLE = 2'd0;
localparam [1:0] TV_WDEC_WALK_SEEK = 2'd1;
localparam [1:0] TV_WDEC_WALK_FETCH = 2'd2;

/* verilator lint_on UNUSEDPARAM */
