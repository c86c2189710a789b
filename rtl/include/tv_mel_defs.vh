// tv_mel local widths, fields and limits
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Bin queue and power
localparam integer TV_MEL_BINQ_DEPTH = 8;
localparam integer TV_MEL_BINQ_ADDR_W = 3;
localparam integer TV_MEL_MAG_W = 24;
localparam integer TV_MEL_HALF_W = 12;
localparam integer TV_MEL_PART_W = 36;
localparam integer TV_MEL_POWER_W = 48;

// Filter table entry and walk
localparam integer TV_MEL_ENTQ_DEPTH = 4;
localparam integer TV_MEL_ENTQ_ADDR_W = 2;
localparam integer TV_MEL_ENT_BIN_LSB = 0;
localparam integer TV_MEL_ENT_BAND_LSB = 9;
localparam integer TV_MEL_ENT_WEIGHT_LSB = 16;
localparam integer TV_MEL_WEIGHT_W = 16;
localparam integer TV_MEL_LEN_W = 10;
localparam [TV_MEL_LEN_W-1:0] TV_MEL_LEN_MAX = 10'd512;
localparam integer TV_MEL_WPROD_W = 40;
localparam integer TV_MEL_TERM_W = 49;
localparam integer TV_MEL_ACC_W = 57;
localparam [TV_BAND_W-1:0] TV_MEL_LAST_BAND = 6'd39;

// Register fields
localparam integer TV_MEL_CTRL_LEN_LSB = 0;
localparam integer TV_MEL_CTRL_SHIFT_LSB = 16;
localparam integer TV_MEL_CTRL_NORM_EN = 20;
localparam integer TV_MEL_CTRL_OFFSET_LSB = 24;
localparam integer TV_MEL_SCALE_LSB = 0;
localparam integer TV_MEL_SCALE_SHIFT_LSB = 16;

// Band arithmetic
localparam integer TV_MEL_VALUE_W = 63;
localparam integer TV_MEL_POS_W = 6;
localparam integer TV_MEL_LOG_INDEX_W = 8;
localparam integer TV_MEL_LOG_FRAC_W = 10;
localparam integer TV_MEL_F_W = 18;
localparam integer TV_MEL_MEAN_W = 27;
localparam integer TV_MEL_G_W = 28;
localparam integer TV_MEL_SCALED_W = 45;

// Frame items: one per band and channel
localparam integer TV_MEL_ITEMS = 80;
localparam integer TV_MEL_ITEM_W = 7;

// Fixed latencies
localparam integer TV_MEL_RING_LATENCY = 5;
localparam integer TV_MEL_MTAB_LATENCY = 2;
/* verilator lint_on UNUSEDPARAM */
