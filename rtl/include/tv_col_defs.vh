// tv_col local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Hand-off queue: up to two finished banks and two end-of-pass tokens
localparam integer TV_COL_QUEUE_DEPTH = 4;
localparam integer TV_COL_QUEUE_PTR_W = 2;
localparam integer TV_COL_EOP_MAX = 2;

// Digit term before sign extension: INT8 shifted left by up to 3, then negated
localparam integer TV_COL_TERM_W = 12;
/* verilator lint_on UNUSEDPARAM */
