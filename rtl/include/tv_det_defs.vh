// tv_det local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Softmax widths
localparam integer TV_DET_EXP_W = 16;
localparam integer TV_DET_SUM_W = 20;
localparam integer TV_DET_RECIP_W = 16;
localparam integer TV_DET_NEWTON_W = 17;
localparam integer TV_DET_PROD_W = 32;

// History: one row of 16 posteriors per model and class
localparam integer TV_DET_ROWS = 32;
localparam integer TV_DET_ROW_ADDR_W = 5;
localparam integer TV_DET_ROW_W = 128;
localparam integer TV_DET_SMOOTH_SUM_W = 12;
localparam integer TV_DET_AVG_W = 17;

// Event FIFO entry: {hop, model, class, score}
localparam integer TV_DET_EVT_W = 45;
localparam integer TV_DET_EVT_ADDR_W = 4;

// Threshold reset values
localparam [7:0] TV_DET_ON_RESET = 8'd255;
localparam [7:0] TV_DET_OFF_RESET = 8'd0;
localparam [7:0] TV_DET_REFR_RESET = 8'd0;
/* verilator lint_on UNUSEDPARAM */
