// tv_pcm local widths and limits
// Every module includes the whole file and uses only some of it
/* verilator lint_off UNUSEDPARAM */

localparam integer TV_PCM_FIFO_DEPTH = 8;
localparam integer TV_PCM_FIFO_ADDR_W = 3;
localparam integer TV_PCM_RING_DEPTH = 1024;
localparam integer TV_PCM_RING_ADDR_W = 10;
localparam integer TV_PCM_RING_W = 2 * TV_PRE_W;
localparam integer TV_PCM_MAX_PENDING = 3;
localparam integer TV_PCM_EXPQ_DEPTH = 4;
localparam integer TV_PCM_EXPQ_ADDR_W = 2;
localparam integer TV_PCM_HANN_W = 17;
localparam integer TV_PCM_HANN_ADDR_W = 9;
localparam integer TV_PCM_MAG_W = 17;
localparam integer TV_PCM_PROD_W = 33;
localparam integer TV_PCM_WIN_PROD_W = 35;
localparam integer TV_PCM_INDEX_W = 9;
localparam [TV_PCM_INDEX_W-1:0] TV_PCM_LAST_INDEX = 9'd511;
/* verilator lint_on UNUSEDPARAM */
