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
localparam integer TV_LC_W = 135;

// Lanes valid in the last word of a sub-plane, 1..64
localparam integer TV_LOOP_TAIL_W = 7;

// Read kinds in the address pipeline
localparam integer TV_LOOP_MODE_W = 2;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_TAP = 2'd0;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_WORD = 2'd1;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_VECTOR = 2'd2;
localparam [TV_LOOP_MODE_W-1:0] TV_LOOP_MODE_EOP = 2'd3;

// Signed widths of the address arithmetic
localparam integer TV_LOOP_OFF_W = 5;
localparam integer TV_LOOP_Q_W = 6;
localparam integer TV_LOOP_BYTE_W = 13;
localparam integer TV_LOOP_ROW_W = 11;
localparam integer TV_LOOP_REL_W = 12;

/* verilator lint_on UNUSEDPARAM */
