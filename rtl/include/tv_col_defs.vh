// tv_col local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Hand-off queue: the stall keeps at most two finished banks and two
// end-of-pass tokens in it, and the spare entries let a push meet a pop while
// those four are queued, which the shared FIFO refuses when it is full
localparam integer TV_COL_QUEUE_DEPTH = 8;
localparam integer TV_COL_QUEUE_PTR_W = 3;
localparam integer TV_COL_EOP_MAX = 2;

// Digit term before sign extension: INT8 shifted left by up to 7, then negated
localparam integer TV_COL_TERM_W = 16;
/* verilator lint_on UNUSEDPARAM */
