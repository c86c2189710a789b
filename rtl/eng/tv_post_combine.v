// Write combiner for streaming lines.
// Lines of R0 bytes arrive in slot order, each with its byte offset in the
// slot and the word that offset falls in. We merge a line into the open word
// and write the word once it is full, keeping the bytes that spill over as
// the start of the next one. The step's last line writes its word at once,
// with the tail bytes 0, and the marker of the layer's last pass writes
// whatever spilled past it. Each line also updates its channel's zero bit,
// and a bitmap marker writes those bits into the word after the step. A
// marker's pulses leave one cycle after its own write, or at once when it
// writes nothing.
module tv_post_combine (
    clk,
    rst_n,
    line_valid,
    line_data,
    line_word,
    line_start,
    line_bytes,
    line_buf,
    line_chan,
    line_seg_first,
    line_flush,
    mark_valid,
    mark_flush,
    mark_bitmap,
    mark_tile_done,
    mark_layer_done,
    comb_wr_valid,
    comb_wr_buf,
    comb_wr_word,
    comb_wr_data,
    comb_tile_done,
    comb_layer_done,
    step_zero
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  localparam integer SPAN_W = TV_WORD_W + TV_POST_LINE_W;

  input wire clk;
  input wire rst_n;

  // Lines and markers from the requantizer, in order
  input wire line_valid;
  input wire [TV_POST_LINE_W-1:0] line_data;
  input wire [TV_ACT_ADDR_W-1:0] line_word;
  input wire [TV_OFFSET_W-1:0] line_start;
  input wire [TV_POST_CTL_KEEP_W-1:0] line_bytes;
  input wire line_buf;
  input wire [TV_CH_IDX_W-1:0] line_chan;
  input wire line_seg_first;
  input wire line_flush;
  input wire mark_valid;
  input wire mark_flush;
  input wire mark_bitmap;
  input wire mark_tile_done;
  input wire mark_layer_done;

  // Words and pulses to the write port
  output wire comb_wr_valid;
  output wire comb_wr_buf;
  output wire [TV_ACT_ADDR_W-1:0] comb_wr_word;
  output wire [TV_WORD_W-1:0] comb_wr_data;
  output wire comb_tile_done;
  output wire comb_layer_done;

  // Zero bit per channel of the step
  output reg [TV_CH_MAX-1:0] step_zero;

  // Input register
  reg a_line;
  reg a_flush;
  reg a_bitmap;
  reg a_tile_done;
  reg a_layer_done;
  reg [TV_POST_LINE_W-1:0] a_data;
  reg [TV_ACT_ADDR_W-1:0] a_word;
  reg [TV_OFFSET_W-1:0] a_start;
  reg [TV_POST_CTL_KEEP_W-1:0] a_bytes;
  reg a_buf;
  reg [TV_CH_IDX_W-1:0] a_chan;
  reg a_seg_first;
  reg a_line_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_line       <= 1'b0;
      a_flush      <= 1'b0;
      a_bitmap     <= 1'b0;
      a_tile_done  <= 1'b0;
      a_layer_done <= 1'b0;
    end else begin
      a_line       <= line_valid;
      a_flush      <= mark_valid && mark_flush;
      a_bitmap     <= mark_valid && mark_bitmap;
      a_tile_done  <= mark_valid && mark_tile_done;
      a_layer_done <= mark_valid && mark_layer_done;
    end
  end

  always @(posedge clk) begin
    if (line_valid) begin
      a_data <= line_data;
      a_word <= line_word;
      a_start <= line_start;
      a_bytes <= line_bytes;
      a_chan <= line_chan;
      a_seg_first <= line_seg_first;
      a_line_flush <= line_flush;
    end
    if (line_valid || mark_valid) begin
      a_buf <= line_buf;
    end
  end

  // Open word
  reg [TV_WORD_W-1:0] open_data;
  reg [TV_ACT_ADDR_W-1:0] open_word;
  reg [TV_OFFSET_W-1:0] open_fill;

  // Merge
  // A line at byte 0 starts a new word, so whatever the open word holds
  // from an earlier layer or from before a reset is dropped.
  wire [SPAN_W-1:0] shifted = {{TV_WORD_W{1'b0}}, a_data} << {a_start, 3'd0};
  wire [TV_WORD_W-1:0] kept = (a_start == {TV_OFFSET_W{1'b0}}) ? {TV_WORD_W{1'b0}} : open_data;
  wire [TV_WORD_W-1:0] merged = kept | shifted[TV_WORD_W-1:0];
  wire [TV_WORD_W-1:0] spill = {{(TV_WORD_W - TV_POST_LINE_W) {1'b0}}, shifted[SPAN_W-1:TV_WORD_W]};
  wire [TV_OFFSET_W:0] line_end = {1'b0, a_start} + a_bytes;
  wire word_full = line_end[TV_OFFSET_W];
  wire line_write = a_line && (word_full || a_line_flush);
  wire flush_write = a_flush && (open_fill != {TV_OFFSET_W{1'b0}});
  wire line_zero = (a_data == {TV_POST_LINE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_fill <= {TV_OFFSET_W{1'b0}};
    end else if (a_line) begin
      open_fill <= (a_line_flush && !word_full) ? {TV_OFFSET_W{1'b0}} : line_end[TV_OFFSET_W-1:0];
    end else if (a_flush) begin
      open_fill <= {TV_OFFSET_W{1'b0}};
    end
  end

  // After a flush the open word moves on to the word after the step, where
  // the bitmap goes
  always @(posedge clk) begin
    if (a_line) begin
      open_data <= word_full ? spill : merged;
      open_word <= a_word + {{(TV_ACT_ADDR_W - 1) {1'b0}}, line_write};
    end else if (flush_write) begin
      open_word <= open_word + 1'b1;
    end
  end

  // Zero bits
  // The step's first line clears the bits of every other channel, so bits
  // from OUT_CH up read 0.
  reg [TV_CH_MAX-1:0] zero_next;

  always @(*) begin
    zero_next = (a_seg_first && (a_chan == {TV_CH_IDX_W{1'b0}})) ? {TV_CH_MAX{1'b0}} : step_zero;
    zero_next[a_chan] = line_zero && (a_seg_first || step_zero[a_chan]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_zero <= {TV_CH_MAX{1'b0}};
    end else if (a_line) begin
      step_zero <= zero_next;
    end
  end

  wire [TV_WORD_W-1:0] bitmap_word = {{(TV_WORD_W - TV_CH_MAX) {1'b0}}, step_zero};

  assign comb_wr_valid = line_write || flush_write || a_bitmap;
  assign comb_wr_buf   = a_buf;
  assign comb_wr_word  = line_write ? a_word : open_word;
  assign comb_wr_data  = line_write ? merged : (a_bitmap ? bitmap_word : open_data);

  // Pulses
  wire mark_write = flush_write || a_bitmap;
  reg  tile_done_late;
  reg  layer_done_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_done_late  <= 1'b0;
      layer_done_late <= 1'b0;
    end else begin
      tile_done_late  <= a_tile_done && mark_write;
      layer_done_late <= a_layer_done && mark_write;
    end
  end

  assign comb_tile_done  = (a_tile_done && !mark_write) || tile_done_late;
  assign comb_layer_done = (a_layer_done && !mark_write) || layer_done_late;

endmodule
