// tv_dma local constants
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// Load sequencer states
localparam TV_LOAD_IDLE = 1'b0;
localparam TV_LOAD_RUN = 1'b1;

// CRC-32 (IEEE 802.3, reflected)
localparam [31:0] TV_CRC_POLY = 32'hEDB8_8320;
localparam [31:0] TV_CRC_INIT = 32'hFFFF_FFFF;

// Beats and bursts
localparam integer TV_BEAT_BYTES_LOG2 = 3;
localparam integer TV_BEATS_W = 13;
localparam integer TV_BURST_W = 5;
localparam integer TV_BURSTS_W = 3;
localparam integer TV_BEATS_PER_WORD = 4;
/* verilator lint_on UNUSEDPARAM */
