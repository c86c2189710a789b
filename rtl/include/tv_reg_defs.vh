// tv_reg local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Dispatcher states
localparam [2:0] TV_DSP_IDLE = 3'd0;
localparam [2:0] TV_DSP_CHECK = 3'd1;
localparam [2:0] TV_DSP_LOAD_REQ = 3'd2;
localparam [2:0] TV_DSP_LOAD_WAIT = 3'd3;
localparam [2:0] TV_DSP_BIND_REQ = 3'd4;
localparam [2:0] TV_DSP_THRESH = 3'd5;
localparam [2:0] TV_DSP_DONE = 3'd6;
localparam [2:0] TV_DSP_SETTLE = 3'd7;

// Descriptor queue
localparam integer TV_DESC_ADDR_W = 3;
localparam integer TV_DESC_LEVEL_W = 4;

// Mel table read handshake
localparam [1:0] TV_MTAB_IDLE = 2'd0;
localparam [1:0] TV_MTAB_WAIT = 2'd1;
localparam [1:0] TV_MTAB_DONE = 2'd2;

// Reset values of the configuration registers
localparam [2:0] TV_CTRL_RESET = 3'b100;
localparam [31:0] TV_MEL_FLOOR_RESET = 32'h0000_0000;
localparam [31:0] TV_MEL_CTRL_RESET = 32'h0000_0000;
localparam [31:0] TV_MEL_SCALE_RESET = 32'h0000_0000;
localparam [31:0] TV_DET_CFG_RESET = 32'h0000_0000;

// Load size limits as 16-bit field values
localparam [15:0] TV_LOAD_BYTES_MIN = 16'd72;
localparam [15:0] TV_LOAD_BYTES_MAX = 16'h8000;

// Implemented bits of ERR_STATUS (codes 1 to 9)
localparam [31:0] TV_ERR_STATUS_MASK = 32'h0000_07FE;
/* verilator lint_on UNUSEDPARAM */
