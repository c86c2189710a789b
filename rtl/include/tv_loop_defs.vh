// tv_loop local fields and sizes

// Each module that includes this file uses only some of the fields, so the
// unused-parameter warning is switched off for this file alone.
/* verilator lint_off UNUSEDPARAM */

// Layer config word held per queued layer
localparam integer TV_LC_KIND = 0;
localparam integer TV_LC_KW = 4;
localparam integer TV_LC_SY2 = 7;
localparam integer TV_LC_SX2 = 8;
localparam integer TV_LC_PADY = 9;
localparam integer TV_LC_PADX = 12;
localparam integer TV_LC_INCH = 15;
localparam integer TV_LC_OUTCH = 24;
localparam integer TV_LC_WOFF = 33;
localparam integer TV_LC_INBUF = 49;
localparam integer TV_LC_INLY = 50;
localparam integer TV_LC_INLX = 52;
localparam integer TV_LC_OUTLY = 54;
localparam integer TV_LC_OUTLX = 56;
localparam integer TV_LC_SUBROWS = 58;
localparam integer TV_LC_PITCH = 64;
localparam integer TV_LC_SUBWORDS = 67;
localparam integer TV_LC_INPW = 73;
localparam integer TV_LC_OUTPW = 83;
localparam integer TV_LC_INVEC = 93;
localparam integer TV_LC_TAPS = 94;
localparam integer TV_LC_TAIL = 99;
localparam integer TV_LC_KW2 = 106;
localparam integer TV_LC_KW3 = 110;
localparam integer TV_LC_KW4 = 114;
localparam integer TV_LC_WBYTES = 119;
localparam integer TV_LC_STREAM = 135;
localparam integer TV_LC_INBASE = 136;
localparam integer TV_LC_TAPBASE = 146;
localparam integer TV_LC_TAPLIVE = 196;
localparam integer TV_LC_SEGBYTES = 201;
localparam integer TV_LC_ROWSHIFT = 215;
localparam integer TV_LC_SLOT = 217;
localparam integer TV_LC_DEPTH = 223;
localparam integer TV_LC_SLOTWORDS = 230;
localparam integer TV_LC_STEPS = 238;
localparam integer TV_LC_TOP = 245;
localparam integer TV_LC_TPOOLN = 255;
localparam integer TV_LC_INBITMAP = 262;
localparam integer TV_LC_STEPWORDS = 263;
localparam integer TV_LC_FIRST = 271;
localparam integer TV_LC_W8 = 272;
localparam integer TV_LC_HBASE = 273;
localparam integer TV_LC_HLIVE = 283;
localparam integer TV_LC_GRUSPAN = 284;
localparam integer TV_LC_NXSPAN = 299;
localparam integer TV_LC_W = 315;

// Lanes valid in the last word of a sub-plane, 1..64
localparam integer TV_LOOP_TAIL_W = 7;

// Read kinds in the address pipeline
localparam integer TV_LOOP_MODE_W = 3;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_TAP = 3'd0;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_WORD = 3'd1;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_VECTOR = 3'd2;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_EOP = 3'd3;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_LINE = 3'd4;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_SLOT = 3'd5;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_ELEMENT = 3'd6;

// Streaming segment lines: bytes of one segment (IN_CH x R0), log2 of R0 / 5
// and the byte address, kept modulo 2^16 because only its word bits 15:6 and
// offset bits 5:0 leave the pipeline
localparam integer TV_LOOP_SEG_BYTES_W = 14;
localparam integer TV_LOOP_ROW_SHIFT_W = 2;
localparam integer TV_LOOP_LINE_W = 16;
localparam integer TV_LOOP_LANE_W = 8;

// Sub-plane phase of a tile, and a channel index times five
localparam integer TV_LOOP_PHASE_W = 3;
localparam integer TV_LOOP_CHAN5_W = TV_CH_IDX_W + 3;

// Signed widths of the address arithmetic
localparam integer TV_LOOP_OFF_W = 5;
localparam integer TV_LOOP_Q_W = 6;
localparam integer TV_LOOP_BYTE_W = 13;
localparam integer TV_LOOP_ROW_W = 11;
localparam integer TV_LOOP_REL_W = 12;

// Dead-input mask builder: one mask bit per input channel, and the builder
// states
localparam integer TV_LOOP_DEAD_W = 1 << TV_CH_IDX_W;
localparam integer TV_LOOP_GROUP_W = TV_CH_IDX_W - TV_OFFSET_W;
localparam integer TV_LOOP_WORD_W = 13;
localparam integer TV_LOOP_BUILD_W = 3;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_IDLE = 3'd0;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_TAPS = 3'd1;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_READ = 3'd2;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_FLUSH = 3'd3;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_VECTOR = 3'd4;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_DONE = 3'd5;
localparam [TV_LOOP_BUILD_W-1:0] TV_LOOP_BUILD_BITMAP = 3'd6;

// GRU layers: gate passes sent to tv_wdec (R, Z, NH, NX), the byte span
// of one gate's blocks, E (I + H), and the offset of the NX blocks,
// E (2 (I + H) + H)
localparam integer TV_LOOP_GRU_PASSES = 4;
localparam integer TV_LOOP_SPAN_W = 15;
localparam integer TV_LOOP_NX_SPAN_W = 16;

// Layers held, the term stream's own and two ahead of it
localparam integer TV_LOOP_SLOTS = 3;
localparam integer TV_LOOP_SLOT_W = 2;
localparam integer TV_LOOP_SLOT_LAST = TV_LOOP_SLOTS - 1;

// Bitmap reads of a streaming mask in flight, at most TV_STREAM_TAPS - 1
localparam integer TV_LOOP_BITMAP_N_W = 3;

/* verilator lint_on UNUSEDPARAM */
