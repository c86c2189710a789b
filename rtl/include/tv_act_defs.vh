// tv_act local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Read pipeline: accept, RAM output, capture, coarse funnel, fine funnel
localparam integer TV_ACT_RD_LATENCY = 4;

// Coarse funnel keeps 64 bytes plus the 7 the fine stage may still skip
localparam integer TV_ACT_COARSE_BYTES = 71;
/* verilator lint_on UNUSEDPARAM */
