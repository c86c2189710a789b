// Word assembly and writeback.
// Requantizer results are merged into one 64-byte word, a part of LANES bytes
// at a time for planes, or one byte or four unit bytes at a time for vector
// outputs, and the word is written with the bytes past its keep count
// cleared. A drain job takes its channel's stored bias byte for every lane
// instead. Lines of a streaming layer go to the write combiner. Logits of the
// last layer leave from the same results.
module tv_post_pack (
    clk,
    rst_n,
    out_valid,
    out_ctl,
    out_bytes,
    gate_wr_valid,
    gate_wr_buf,
    gate_wr_word,
    gate_wr_data,
    post_wr_valid,
    post_wr_buf,
    post_wr_word,
    post_wr_data,
    post_tile_done,
    post_layer_done,
    post_logit_valid,
    post_logit_class,
    post_logit_value,
    post_logit_last,
    post_step_zero
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  parameter integer LANES = TV_POST_LANES;

  localparam integer PART_BYTES_W = LANES * 8;
  localparam integer PARTS = TV_LANES / LANES;
  localparam integer PART_SEL_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam integer QUAD_W = TV_POST_GATE_UNITS * 8;

  input wire clk;
  input wire rst_n;

  // Requantizer results
  input wire out_valid;
  input wire [TV_POST_CTL_W-1:0] out_ctl;
  input wire [PART_BYTES_W-1:0] out_bytes;

  // h' word of a GRU step
  input wire gate_wr_valid;
  input wire gate_wr_buf;
  input wire [TV_ACT_ADDR_W-1:0] gate_wr_word;
  input wire [TV_WORD_W-1:0] gate_wr_data;

  // Writes to tv_act
  output reg post_wr_valid;
  output reg post_wr_buf;
  output reg [TV_ACT_ADDR_W-1:0] post_wr_word;
  output reg [TV_WORD_W-1:0] post_wr_data;
  output reg post_tile_done;
  output reg post_layer_done;

  // Logits to tv_det
  output reg post_logit_valid;
  output reg [TV_CLASS_W-1:0] post_logit_class;
  output reg [TV_ACT_W-1:0] post_logit_value;
  output reg post_logit_last;
  output wire [TV_CH_MAX-1:0] post_step_zero;

  // Word assembly
  wire [           1:0] out_kind = out_ctl[TV_POST_CTL_KIND+:2];
  wire [           5:0] out_pos = out_ctl[TV_POST_CTL_POS+:6];
  wire [           7:0] out_byte = out_ctl[TV_POST_CTL_ZERO] ? 8'd0 : out_bytes[7:0];
  wire [PART_SEL_W-1:0] out_part = out_pos[PART_SEL_W-1:0];
  wire                  out_line = out_valid && out_ctl[TV_POST_CTL_LINE];
  wire                  direct_write = out_valid && out_ctl[TV_POST_CTL_WRITE];
  wire                  comb_wr_valid;
  wire                  comb_tile_done;
  wire                  comb_layer_done;
  reg  [ TV_WORD_W-1:0] word_acc;
  reg  [ TV_WORD_W-1:0] word_merged;
  reg  [ TV_WORD_W-1:0] part_merged;

  always @(*) begin
    part_merged = word_acc;
    part_merged[out_part*PART_BYTES_W+:PART_BYTES_W] = out_bytes;
  end

  // A four-lane group job keeps only the bytes of lanes that have a record
  wire out_quad = out_ctl[TV_POST_CTL_QUAD];
  wire [TV_POST_GATE_COUNT_W-1:0] out_units = out_ctl[TV_POST_CTL_UNITS+:TV_POST_GATE_COUNT_W];
  reg [QUAD_W-1:0] quad_bytes;
  integer unit;

  always @(*) begin
    for (unit = 0; unit < TV_POST_GATE_UNITS; unit = unit + 1) begin
      quad_bytes[unit*8+:8] = (unit < out_units) ? out_bytes[unit*8+:8] : 8'd0;
    end
  end

  always @(*) begin
    word_merged = word_acc;
    if (out_quad) begin
      word_merged[out_pos[5:2]*QUAD_W+:QUAD_W] = quad_bytes;
    end else begin
      word_merged[out_pos*8+:8] = out_byte;
    end
  end

  // Bias byte store
  // Byte 0 of the first job of a requantized bias-only tile-channel is the
  // byte of every lane, so it is all we keep.
  reg  [            7:0] bias_byte                                         [0:TV_CH_MAX-1];
  wire [TV_CH_IDX_W-1:0] out_chan = out_ctl[TV_POST_CTL_CHAN+:TV_CH_IDX_W];
  wire                   out_drain = out_ctl[TV_POST_CTL_DRAIN];

  always @(posedge clk) begin
    if (out_valid && out_ctl[TV_POST_CTL_STORE]) begin
      bias_byte[out_chan] <= out_bytes[7:0];
    end
  end

  wire [TV_WORD_W-1:0] drain_word = {TV_WORD_BYTES{bias_byte[out_chan]}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_acc         <= {TV_WORD_W{1'b0}};
      post_wr_valid    <= 1'b0;
      post_tile_done   <= 1'b0;
      post_layer_done  <= 1'b0;
      post_logit_valid <= 1'b0;
    end else begin
      post_wr_valid <= direct_write || comb_wr_valid || gate_wr_valid;
      post_tile_done   <= (out_valid && !out_line && out_ctl[TV_POST_CTL_TILE_DONE]) ||
          comb_tile_done;
      post_layer_done  <= (out_valid && !out_line && out_ctl[TV_POST_CTL_LAYER_DONE]) ||
          comb_layer_done;
      post_logit_valid <= out_valid && out_ctl[TV_POST_CTL_LOGIT];
      if (out_valid) begin
        case (out_kind)
          TV_POST_JOB_LO: word_acc <= part_merged;
          TV_POST_JOB_HI: word_acc <= {TV_WORD_W{1'b0}};
          TV_POST_JOB_BYTE:
          word_acc <= out_ctl[TV_POST_CTL_WRITE] ? {TV_WORD_W{1'b0}} : word_merged;
          default: word_acc <= word_acc;
        endcase
      end
    end
  end

  // Byte keep mask of the word being written
  wire [TV_POST_CTL_KEEP_W-1:0] out_keep = out_ctl[TV_POST_CTL_KEEP+:TV_POST_CTL_KEEP_W];
  reg [TV_WORD_W-1:0] keep_mask;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < TV_WORD_BYTES; lane = lane + 1) begin
      keep_mask[lane*8+:8] = (lane < out_keep) ? 8'hFF : 8'h00;
    end
  end

  wire [TV_WORD_W-1:0] out_word = out_drain ? drain_word :
      ((out_kind == TV_POST_JOB_HI) ? part_merged : word_merged);
  wire [TV_WORD_W-1:0] out_kept = out_word & keep_mask;

  // Streaming lines
  wire comb_wr_buf;
  wire [TV_ACT_ADDR_W-1:0] comb_wr_word;
  wire [TV_WORD_W-1:0] comb_wr_data;

  tv_post_combine u_combine (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_valid     (out_line && (out_kind == TV_POST_JOB_HI)),
      .line_data      (out_kept[TV_POST_LINE_W-1:0]),
      .line_word      (out_ctl[TV_POST_CTL_ADDR+:TV_ACT_ADDR_W]),
      .line_start     (out_ctl[TV_POST_CTL_START+:TV_OFFSET_W]),
      .line_bytes     (out_keep),
      .line_buf       (out_ctl[TV_POST_CTL_BUF]),
      .line_chan      (out_chan),
      .line_seg_first (out_ctl[TV_POST_CTL_SEG_FIRST]),
      .line_flush     (out_ctl[TV_POST_CTL_FLUSH]),
      .mark_valid     (out_line && (out_kind == TV_POST_JOB_MARK)),
      .mark_flush     (out_ctl[TV_POST_CTL_FLUSH]),
      .mark_bitmap    (out_ctl[TV_POST_CTL_BITMAP]),
      .mark_tile_done (out_ctl[TV_POST_CTL_TILE_DONE]),
      .mark_layer_done(out_ctl[TV_POST_CTL_LAYER_DONE]),
      .comb_wr_valid  (comb_wr_valid),
      .comb_wr_buf    (comb_wr_buf),
      .comb_wr_word   (comb_wr_word),
      .comb_wr_data   (comb_wr_data),
      .comb_tile_done (comb_tile_done),
      .comb_layer_done(comb_layer_done),
      .step_zero      (post_step_zero)
  );

  // Writeback
  // A combiner write lags its line by one cycle. Only a streaming plane
  // layer uses the combiner, and the next layer's first direct write comes
  // later than that lag, so the two never meet. A GRU writes only its h'
  // word, and its layer ends after that write.
  always @(posedge clk) begin
    if (direct_write) begin
      post_wr_buf  <= out_ctl[TV_POST_CTL_BUF];
      post_wr_word <= out_ctl[TV_POST_CTL_ADDR+:TV_ACT_ADDR_W];
      post_wr_data <= out_kept;
    end else if (comb_wr_valid) begin
      post_wr_buf  <= comb_wr_buf;
      post_wr_word <= comb_wr_word;
      post_wr_data <= comb_wr_data;
    end else if (gate_wr_valid) begin
      post_wr_buf  <= gate_wr_buf;
      post_wr_word <= gate_wr_word;
      post_wr_data <= gate_wr_data;
    end
    if (out_valid && out_ctl[TV_POST_CTL_LOGIT]) begin
      post_logit_class <= out_ctl[TV_POST_CTL_CLASS+:TV_CLASS_W];
      post_logit_value <= out_byte;
      post_logit_last  <= out_ctl[TV_POST_CTL_LOGIT_LAST];
    end
  end

endmodule
