// Tarvisio-KWS shared widths, fields, opcodes and codes
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Top-level buses
localparam integer TV_APB_ADDR_W = 12;
localparam integer TV_APB_DATA_W = 32;
localparam integer TV_AXI_ADDR_W = 32;
localparam integer TV_AXI_DATA_W = 64;
localparam integer TV_AXI_ID_W = 4;
localparam integer TV_AXIS_DATA_W = 32;
localparam integer TV_PCM_W = 16;

// AXI constants driven by tv_dma
localparam [TV_AXI_ID_W-1:0] TV_AXI_ID = 4'd0;
localparam [2:0] TV_AXI_SIZE_8B = 3'd3;
localparam [1:0] TV_AXI_BURST_INCR = 2'b01;
localparam [3:0] TV_AXI_CACHE = 4'b0011;
localparam [2:0] TV_AXI_PROT = 3'b000;
localparam [1:0] TV_AXI_RESP_OKAY = 2'b00;
localparam [1:0] TV_AXI_RESP_SLVERR = 2'b10;
localparam [1:0] TV_AXI_RESP_DECERR = 2'b11;
localparam integer TV_AXI_MAX_BEATS = 16;
localparam integer TV_AXI_MAX_OUTSTANDING = 4;

// Register map (byte offsets)
localparam [TV_APB_ADDR_W-1:0] TV_REG_ID = 12'h000;
localparam [TV_APB_ADDR_W-1:0] TV_REG_CTRL = 12'h004;
localparam [TV_APB_ADDR_W-1:0] TV_REG_PREEMPH = 12'h008;
localparam [TV_APB_ADDR_W-1:0] TV_REG_STATUS = 12'h00C;
localparam [TV_APB_ADDR_W-1:0] TV_REG_IRQ_STATUS = 12'h010;
localparam [TV_APB_ADDR_W-1:0] TV_REG_IRQ_ENABLE = 12'h014;
localparam [TV_APB_ADDR_W-1:0] TV_REG_ERR_STATUS = 12'h018;
localparam [TV_APB_ADDR_W-1:0] TV_REG_ERR_FIRST = 12'h01C;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DESC0 = 12'h020;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DESC1 = 12'h024;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DESC2 = 12'h028;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DESC3 = 12'h02C;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DESC_PUSH = 12'h030;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DESC_DONE = 12'h034;
localparam [TV_APB_ADDR_W-1:0] TV_REG_EVENT_COUNT = 12'h040;
localparam [TV_APB_ADDR_W-1:0] TV_REG_EVENT_HOP = 12'h044;
localparam [TV_APB_ADDR_W-1:0] TV_REG_EVENT_INFO = 12'h048;
localparam [TV_APB_ADDR_W-1:0] TV_REG_EVENT_POP = 12'h04C;
localparam [TV_APB_ADDR_W-1:0] TV_REG_HOP = 12'h050;
localparam [TV_APB_ADDR_W-1:0] TV_REG_PERF_HOP_CYCLES = 12'h054;
localparam [TV_APB_ADDR_W-1:0] TV_REG_PERF_COL_BUSY = 12'h058;
localparam [TV_APB_ADDR_W-1:0] TV_REG_PERF_OVERRUNS = 12'h05C;
localparam [TV_APB_ADDR_W-1:0] TV_REG_MEL_FLOOR = 12'h060;
localparam [TV_APB_ADDR_W-1:0] TV_REG_MEL_CTRL = 12'h064;
localparam [TV_APB_ADDR_W-1:0] TV_REG_MEL_SCALE = 12'h068;
localparam [TV_APB_ADDR_W-1:0] TV_REG_MEL_TAB_ADDR = 12'h070;
localparam [TV_APB_ADDR_W-1:0] TV_REG_MEL_TAB_DATA = 12'h074;
localparam [TV_APB_ADDR_W-1:0] TV_REG_DET_CFG = 12'h080;
localparam [TV_APB_ADDR_W-1:0] TV_REG_PERF_DROPPED = 12'h084;

localparam [31:0] TV_ID_VALUE = 32'h5456_4B31;

// CTRL fields
localparam integer TV_CTRL_RUN = 0;
localparam integer TV_CTRL_PREEMPH_EN = 1;
localparam integer TV_CTRL_ZERO_SKIP = 2;

// IRQ_STATUS and IRQ_ENABLE fields
localparam integer TV_IRQ_EVENT = 0;
localparam integer TV_IRQ_DONE = 1;
localparam integer TV_IRQ_ERROR = 2;
localparam integer TV_IRQ_W = 3;

// Error codes; ERR_STATUS bit n is error code n
localparam integer TV_ERR_W = 4;
localparam [TV_ERR_W-1:0] TV_ERR_NONE = 4'd0;
localparam [TV_ERR_W-1:0] TV_ERR_DESC_BAD = 4'd1;
localparam [TV_ERR_W-1:0] TV_ERR_LOAD_BUSY = 4'd2;
localparam [TV_ERR_W-1:0] TV_ERR_LOAD_AXI = 4'd3;
localparam [TV_ERR_W-1:0] TV_ERR_LOAD_CRC = 4'd4;
localparam [TV_ERR_W-1:0] TV_ERR_BIND_INVALID = 4'd5;
localparam [TV_ERR_W-1:0] TV_ERR_BIND_PENDING = 4'd6;
localparam [TV_ERR_W-1:0] TV_ERR_OVERRUN = 4'd7;
localparam [TV_ERR_W-1:0] TV_ERR_MODEL_BAD = 4'd8;
localparam [TV_ERR_W-1:0] TV_ERR_EVENT_OVF = 4'd9;
localparam [TV_ERR_W-1:0] TV_ERR_STREAM_BAD = 4'd10;
localparam integer TV_ERR_COUNT = 11;

// Descriptor queue
localparam integer TV_DESC_W = 128;
localparam integer TV_DESC_DEPTH = 8;
localparam [3:0] TV_OP_LOAD = 4'd1;
localparam [3:0] TV_OP_BIND = 4'd2;
localparam [3:0] TV_OP_THRESH = 4'd3;

// Descriptor fields (bit positions in the 128-bit descriptor)
localparam integer TV_DF_OP_LSB = 0;
localparam integer TV_DF_IRQ = 4;
localparam integer TV_DF_LOAD_SLOT_LSB = 8;
localparam integer TV_DF_LOAD_SRC_LSB = 32;
localparam integer TV_DF_LOAD_BYTES_LSB = 64;
localparam integer TV_DF_BIND_MODEL = 8;
localparam integer TV_DF_BIND_SLOT_LSB = 9;
localparam integer TV_DF_BIND_CHAN = 11;
localparam integer TV_DF_BIND_REPLACE = 12;
localparam integer TV_DF_BIND_HOP_LSB = 32;
localparam integer TV_DF_THR_MODEL = 8;
localparam integer TV_DF_THR_CLASS_LSB = 12;
localparam integer TV_DF_THR_ON_LSB = 32;
localparam integer TV_DF_THR_OFF_LSB = 40;
localparam integer TV_DF_THR_REFR_LSB = 48;

// Models, slots and hops
localparam integer TV_MODELS = 2;
localparam integer TV_SLOTS = 3;
localparam integer TV_SLOT_W = 2;
localparam [TV_SLOT_W-1:0] TV_SLOT_NONE = 2'd3;
localparam integer TV_HOP_W = 32;
localparam integer TV_IMAGE_MIN_BYTES = 72;
localparam integer TV_IMAGE_MAX_BYTES = 32768;
localparam integer TV_BYTES_W = 16;

// Weight slot RAM
localparam integer TV_SLOT_WORD_W = 256;
localparam integer TV_SLOT_DEPTH = 1024;
localparam integer TV_SLOT_ADDR_W = 10;
localparam integer TV_SLOT_READERS = 3;
localparam integer TV_SLOT_RD_SCHED = 0;
localparam integer TV_SLOT_RD_WDEC = 1;
localparam integer TV_SLOT_RD_POST = 2;

// Model image header (slot word 0)
localparam [31:0] TV_IMG_MAGIC = 32'h4B57_5654;
localparam integer TV_IMG_MAGIC_LSB = 0;
localparam integer TV_IMG_NLAYERS_LSB = 32;
localparam integer TV_IMG_NCLASSES_LSB = 40;
localparam integer TV_IMG_LY0_LSB = 48;
localparam integer TV_IMG_LX0_LSB = 52;
localparam integer TV_IMG_STREAM = 56;
localparam integer TV_IMG_BYTES_LSB = 64;
localparam integer TV_IMG_WARMUP_LSB = 80;
localparam integer TV_IMG_FOOT0_LSB = 96;
localparam integer TV_IMG_FOOT1_LSB = 112;
localparam integer TV_WARMUP_W = 16;
localparam integer TV_FOOT_W = 16;
localparam integer TV_MAX_LAYERS = 32;
localparam integer TV_MAX_CLASSES = 16;

// Layer descriptor (slot word 1 + layer)
localparam integer TV_LD_KIND_LSB = 0;
localparam integer TV_LD_KH_LSB = 4;
localparam integer TV_LD_KW_LSB = 7;
localparam integer TV_LD_SY2 = 10;
localparam integer TV_LD_SX2 = 11;
localparam integer TV_LD_PADY_LSB = 12;
localparam integer TV_LD_PADX_LSB = 15;
localparam integer TV_LD_CLAMP_LSB = 18;
localparam integer TV_LD_RELU6_LSB = 20;
localparam integer TV_LD_W8 = 28;
localparam integer TV_LD_INCH_LSB = 32;
localparam integer TV_LD_OUTCH_LSB = 40;
localparam integer TV_LD_WOFF_LSB = 64;
localparam integer TV_LD_WBYTES_LSB = 80;
localparam integer TV_LD_POFF_LSB = 96;

// Ring fields of a streaming layer descriptor
localparam integer TV_LD_RING_BASE_LSB = 128;
localparam integer TV_LD_RING_BUF = 140;
localparam integer TV_LD_RING_BITMAP = 141;
localparam integer TV_LD_RING_DEPTH_LSB = 144;
localparam integer TV_LD_RING_WORDS_LSB = 152;
localparam integer TV_LD_TPOOL_N_LSB = 160;
localparam integer TV_LD_OUT_BASE_LSB = 168;
localparam integer TV_LD_OUT_BUF = 180;

// Layer kinds
localparam integer TV_KIND_W = 4;
localparam [TV_KIND_W-1:0] TV_KIND_CONV = 4'd0;
localparam [TV_KIND_W-1:0] TV_KIND_DWCONV = 4'd1;
localparam [TV_KIND_W-1:0] TV_KIND_PWCONV = 4'd2;
localparam [TV_KIND_W-1:0] TV_KIND_AVGPOOL = 4'd3;
localparam [TV_KIND_W-1:0] TV_KIND_GAPOOL = 4'd4;
localparam [TV_KIND_W-1:0] TV_KIND_FC = 4'd5;
localparam [TV_KIND_W-1:0] TV_KIND_TPOOL = 4'd6;
localparam [TV_KIND_W-1:0] TV_KIND_GRU = 4'd7;

// Clamp modes
localparam [1:0] TV_CLAMP_NONE = 2'd0;
localparam [1:0] TV_CLAMP_RELU = 2'd1;
localparam [1:0] TV_CLAMP_RELU6 = 2'd2;
localparam [1:0] TV_CLAMP_GATE = 2'd3;

// Layer limits
localparam integer TV_K_MAX = 5;
localparam integer TV_K_W = 3;
localparam integer TV_PAD_W = 3;
localparam integer TV_TAPS_W = 5;
localparam integer TV_CH_MAX = 256;
localparam integer TV_CH_W = 9;
localparam integer TV_CH_IDX_W = 8;
localparam integer TV_LEVEL_W = 2;
localparam integer TV_LEVEL_MAX = 3;

// Streaming rings and stream state
localparam integer TV_RING_DEPTH_MAX = 64;
localparam integer TV_RING_DEPTH_W = 7;
localparam integer TV_RING_SLOT_W = 6;
localparam integer TV_RING_WORDS_W = 8;
localparam integer TV_TPOOL_N_MAX = 64;
localparam integer TV_TPOOL_N_W = 7;
localparam integer TV_STREAM_TAPS = 5;

// Parameter record (64 bits per output channel)
localparam integer TV_BIAS_W = 24;
localparam integer TV_MULT_W = 32;
localparam integer TV_SHIFT_W = 6;
localparam integer TV_PR_BIAS_LSB = 0;
localparam integer TV_PR_MULT_LSB = 24;
localparam integer TV_PR_SHIFT_LSB = 56;

// Activations and column
localparam integer TV_LANES = 64;
localparam integer TV_ACT_W = 8;
localparam integer TV_ACC_W = 24;
localparam integer TV_WORD_BYTES = 64;
localparam integer TV_WORD_W = 512;
localparam integer TV_ACT_WORDS = 768;
localparam integer TV_ACT_ADDR_W = 10;
localparam integer TV_ACT_BANK_ADDR_W = 9;
localparam integer TV_ACT_ZF_WINDOW = 64;
localparam integer TV_OFFSET_W = 6;
localparam integer TV_TILE_W = 10;
localparam integer TV_FEAT_BANDS = 40;
localparam integer TV_FEAT_FRAMES = 64;
localparam integer TV_BAND_W = 6;
localparam integer TV_SUBROWS_W = 6;
localparam integer TV_PITCH_LOG2_W = 3;
localparam integer TV_SUBWORDS_W = 6;

// CSD digit: sign and shift (weight value = sum of +-2^shift). Dense lane
// digits carry a 3-bit shift because INT8 weights reach bit 7.
localparam integer TV_DIGIT_SHIFT_W = 2;
localparam integer TV_LANE_SHIFT_W = 3;
localparam integer TV_EMPTY_W = 9;

// Weights dropped in one pass, reported by tv_wdec
localparam integer TV_DROP_COUNT_W = 16;

// Term tag carried from tv_loop through tv_act to tv_col
localparam integer TV_TAG_EOP = 0;
localparam integer TV_TAG_NEG = 1;
localparam integer TV_TAG_SHIFT_LSB = 2;
localparam integer TV_TAG_FIRST = 4;
localparam integer TV_TAG_LAST = 5;
localparam integer TV_TAG_OC_LSB = 6;
localparam integer TV_TAG_TILE_LSB = 14;
localparam integer TV_TAG_EMPTY_LSB = 24;
localparam integer TV_TAG_DENSE = 33;
localparam integer TV_TAG_LANE_NZ_LSB = 34;
localparam integer TV_TAG_LANE_NEG_LSB = 98;
localparam integer TV_TAG_LANE_SHIFT_LSB = 162;
localparam integer TV_TAG_W = 354;

// INT8 dense mode: elements of one pass (I + H of a GRU gate pass), term
// cycles per element, and block bytes of a group of up to 32 or 64 outputs
localparam integer TV_DENSE8_ELEM_MAX = 320;
localparam integer TV_DENSE8_ELEM_W = 9;
localparam integer TV_DENSE8_CYCLES = 4;
localparam integer TV_DENSE8_HALF_OUTPUTS = 32;

// GRU layers: hidden units, passes in their fixed order, records per unit
localparam integer TV_GRU_H_MAX = 64;
localparam integer TV_GRU_H_W = 7;
localparam integer TV_GRU_PASS_W = 3;
localparam [TV_GRU_PASS_W-1:0] TV_GRU_PASS_STATE = 3'd0;
localparam [TV_GRU_PASS_W-1:0] TV_GRU_PASS_R = 3'd1;
localparam [TV_GRU_PASS_W-1:0] TV_GRU_PASS_Z = 3'd2;
localparam [TV_GRU_PASS_W-1:0] TV_GRU_PASS_NH = 3'd3;
localparam [TV_GRU_PASS_W-1:0] TV_GRU_PASS_NX = 3'd4;
localparam integer TV_GRU_RECORDS = 4;

// Gate values (GATE clamp): 12 bits with 8 fraction bits, tables indexed in
// steps of 1/64 over the non-negative inputs
localparam integer TV_GATE_W = 12;
localparam integer TV_GATE_FRAC = 8;
localparam integer TV_GATE_TAB_DEPTH = 512;
localparam integer TV_GATE_TAB_ADDR_W = 9;
localparam integer TV_GATE_SIG_W = 8;
localparam integer TV_GATE_TANH_W = 7;

// Detection
localparam integer TV_SCORE_W = 8;
localparam integer TV_CLASS_W = 4;
localparam integer TV_SMOOTH_MAX = 16;
localparam integer TV_EVENT_DEPTH = 16;
localparam integer TV_EVENT_COUNT_W = 5;
localparam integer TV_REFR_W = 8;

// Front end
localparam integer TV_HOP_SAMPLES = 256;
localparam integer TV_WINDOW = 512;
localparam integer TV_PRE_W = 17;
localparam integer TV_EXP_W = 4;
localparam integer TV_FFT_IN_W = 18;
localparam integer TV_SPEC_W = 24;
localparam integer TV_BIN_W = 9;
localparam integer TV_BINS = 257;
localparam integer TV_MEL_TAB_DEPTH = 512;
localparam integer TV_MEL_TAB_ADDR_W = 9;
/* verilator lint_on UNUSEDPARAM */
