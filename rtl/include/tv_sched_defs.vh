// tv_sched local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Slot words
localparam [TV_SLOT_ADDR_W-1:0] TV_SCHED_HEADER_WORD = 10'd0;

// Activation capacity per buffer in words
localparam integer TV_SCHED_CAP_W = 15;
localparam [TV_SCHED_CAP_W-1:0] TV_SCHED_CAPACITY = 15'd768;
localparam [TV_FOOT_W:0] TV_SCHED_FOOT_MAX = {
  {(TV_FOOT_W + 1 - TV_SCHED_CAP_W) {1'b0}}, TV_SCHED_CAPACITY
};

// Stream state of one model position
localparam integer TV_SCHED_LAYER_W = 5;
localparam integer TV_SCHED_STATE_ENTRIES = TV_MODELS * TV_MAX_LAYERS;
localparam integer TV_SCHED_OFFSET_W = 16;

// Image offsets and sums
localparam integer TV_SCHED_SUM_W = 17;

// Dense area in 32-byte words, up to 8 x 256 for an INT8 FC
localparam integer TV_SCHED_DENSE_W = 12;

// Feature copy staging: up to eight words of 64 bytes
localparam integer TV_SCHED_STAGE_WORDS = 8;

// Engine clock kept on after the hop ends
localparam [1:0] TV_SCHED_CLK_TAIL = 2'd3;

// Model sequencer states
localparam integer TV_SCHED_ST_W = 4;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_IDLE = 4'd0;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_SELECT = 4'd1;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_HDR_READ = 4'd2;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_HDR_CHECK = 4'd3;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_CHK_READ = 4'd4;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_CHK_CHECK = 4'd5;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_ABORT = 4'd6;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_RUN_READ = 4'd7;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_RUN_DERIVE = 4'd8;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_RUN_HAND = 4'd9;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_DRAIN = 4'd10;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_NEXT = 4'd11;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_HOP_END = 4'd12;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_STOP = 4'd13;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_BIND = 4'd14;
localparam [TV_SCHED_ST_W-1:0] TV_SCHED_RUN_RING = 4'd15;

/* verilator lint_on UNUSEDPARAM */
