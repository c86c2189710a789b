// tv_post local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Requantization lanes per cycle
localparam integer TV_POST_LANES = 32;

// Widths inside the requantizer
localparam integer TV_POST_V_W = 25;
localparam integer TV_POST_PP_W = 33;
localparam integer TV_POST_HALF_W = 41;
localparam integer TV_POST_Q_W = 58;

// Shifts from 57 up always round to zero because the product is below 2^56
localparam [5:0] TV_POST_SHIFT_ZERO = 6'd57;

// Job kinds
localparam [1:0] TV_POST_JOB_LO = 2'd0;
localparam [1:0] TV_POST_JOB_HI = 2'd1;
localparam [1:0] TV_POST_JOB_BYTE = 2'd2;
localparam [1:0] TV_POST_JOB_MARK = 2'd3;

// Job control word, carried alongside the requantizer
localparam integer TV_POST_CTL_KIND = 0;
localparam integer TV_POST_CTL_POS = 2;
localparam integer TV_POST_CTL_ZERO = 8;
localparam integer TV_POST_CTL_WRITE = 9;
localparam integer TV_POST_CTL_ADDR = 10;
localparam integer TV_POST_CTL_BUF = 20;
localparam integer TV_POST_CTL_LOGIT = 21;
localparam integer TV_POST_CTL_CLASS = 22;
localparam integer TV_POST_CTL_LOGIT_LAST = 26;
localparam integer TV_POST_CTL_TILE_DONE = 27;
localparam integer TV_POST_CTL_LAYER_DONE = 28;
localparam integer TV_POST_CTL_KEEP = 29;
localparam integer TV_POST_CTL_KEEP_W = 7;
localparam integer TV_POST_CTL_LINE = 36;
localparam integer TV_POST_CTL_START = 37;
localparam integer TV_POST_CTL_CHAN = 43;
localparam integer TV_POST_CTL_DRAIN = 51;
localparam integer TV_POST_CTL_STORE = 52;
localparam integer TV_POST_CTL_FLUSH = 53;
localparam integer TV_POST_CTL_BITMAP = 54;
localparam integer TV_POST_CTL_SEG_FIRST = 55;
localparam integer TV_POST_CTL_GATE = 56;
localparam integer TV_POST_CTL_PASS = 57;
localparam integer TV_POST_CTL_UNITS = 60;
localparam integer TV_POST_CTL_GATE_LAST = 63;
localparam integer TV_POST_CTL_QUAD = 64;
localparam integer TV_POST_CTL_W = 65;

// Unit jobs: GRU gate jobs and four-lane group jobs take up to four units
// per requantizer job, each with its own record. A gate job's count field
// holds 1 to 4, and a group job's 0 to 4.
localparam integer TV_POST_GATE_UNITS = 4;
localparam integer TV_POST_GATE_COUNT_W = 3;
localparam integer TV_POST_GATE_SLOTS = TV_GRU_H_MAX / TV_POST_GATE_UNITS;

// Gate arithmetic widths: the table sum s, its product r b, the tanh index
// before saturation and the z (h - n) product
localparam integer TV_POST_GATE_SUM_W = 21;
localparam integer TV_POST_GATE_PROD_W = 21;
localparam integer TV_POST_GATE_TIDX_W = 11;
localparam integer TV_POST_GATE_MIX_W = 18;

// Parameter prefetch: slot words in the FIFO, four records per word
localparam integer TV_POST_PFIFO_DEPTH = 4;
localparam integer TV_POST_PFIFO_ADDR_W = 2;
localparam integer TV_POST_RECORD_W = 64;

// Global pooling: sums in the adder tree and its queue
localparam integer TV_POST_POOL_DEPTH = 4;
localparam integer TV_POST_POOL_ADDR_W = 2;

// Layer config record held for the current and the next layer
localparam integer TV_POST_CFG_KIND = 0;
localparam integer TV_POST_CFG_CLAMP = 4;
localparam integer TV_POST_CFG_RELU6 = 6;
localparam integer TV_POST_CFG_OUTCH = 14;
localparam integer TV_POST_CFG_RECORD = 23;
localparam integer TV_POST_CFG_RECORD_W = 12;
localparam integer TV_POST_CFG_INBUF = 35;
localparam integer TV_POST_CFG_OPW = 36;
localparam integer TV_POST_CFG_VECTOR = 46;
localparam integer TV_POST_CFG_LAST = 47;
localparam integer TV_POST_CFG_TAIL = 48;
localparam integer TV_POST_CFG_SUBW = 55;
localparam integer TV_POST_CFG_STREAM = 61;
localparam integer TV_POST_CFG_BASE = 62;
localparam integer TV_POST_CFG_BITMAP = 72;
localparam integer TV_POST_CFG_PART_LAST = 73;
localparam integer TV_POST_CFG_W = 79;

// Streaming lines: at most 40 bytes (R0 = 40 >> LY0), packed from byte 0 of
// the output slot, and a byte offset in the slot of 16 bits
localparam integer TV_POST_LINE_BYTES = 40;
localparam integer TV_POST_LINE_W = TV_POST_LINE_BYTES * 8;
localparam integer TV_POST_SLOT_BYTE_W = 16;
/* verilator lint_on UNUSEDPARAM */
