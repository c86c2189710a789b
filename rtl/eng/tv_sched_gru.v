// INT8 dense and GRU rules of a layer descriptor, beside the decoder of
// tv_sched_desc and in step with its stages. The first stage registers the
// field rules and the sizes of the dense area and of a GRU's records, and the
// second compares them with W_BYTES and the image end. We also keep whether
// the layer before was a GRU, whose output ring shares its input buffer, and
// find the previous slot of every streaming input ring for the GRU's state.
module tv_sched_gru (
    clk,
    rst_n,
    restart,
    valid,
    advance,
    stream,
    last,
    kind,
    clamp,
    w8,
    pad_none,
    in_ch,
    out_ch,
    w_offset_low,
    p_offset,
    ring_buf,
    run_ring_buf,
    depth,
    words,
    wp,
    w_bytes_s2,
    image_limit,
    ring_start,
    after_gru,
    dense8_s2,
    rules_ok,
    prev_word
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  localparam [TV_RING_DEPTH_W-1:0] DEPTH_TWO = 7'd2;
  localparam [TV_CH_W-1:0] H_MAX = TV_GRU_H_MAX[TV_CH_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire restart;

  // Slot word of the first stage
  input wire valid;
  input wire advance;
  input wire stream;
  input wire last;
  input wire [TV_KIND_W-1:0] kind;
  input wire [1:0] clamp;
  input wire w8;
  input wire pad_none;
  input wire [TV_CH_W-1:0] in_ch;
  input wire [TV_CH_W-1:0] out_ch;
  input wire [4:0] w_offset_low;
  input wire [TV_BYTES_W-1:0] p_offset;
  input wire ring_buf;
  input wire run_ring_buf;
  input wire [TV_RING_DEPTH_W-1:0] depth;
  input wire [TV_RING_WORDS_W-1:0] words;
  input wire [TV_RING_SLOT_W-1:0] wp;

  // Second stage
  input wire [TV_BYTES_W-1:0] w_bytes_s2;
  input wire [TV_BYTES_W-1:0] image_limit;
  input wire [TV_ACT_ADDR_W-1:0] ring_start;
  output reg after_gru;
  output reg dense8_s2;
  output wire rules_ok;
  output reg [TV_ACT_ADDR_W-1:0] prev_word;

  wire is_gru = (kind == TV_KIND_GRU);
  wire is_fc = (kind == TV_KIND_FC);

  // Field rules
  wire clamp_ok = (clamp == TV_CLAMP_GATE) == is_gru;
  wire w8_ok = !w8 || is_fc || is_gru;
  wire gru_ok = !is_gru || (stream && w8 && !last && pad_none && (out_ch <= H_MAX) &&
      (w_offset_low == 5'd0));
  wire ring_ok = !after_gru || ((ring_buf == run_ring_buf) && (depth >= DEPTH_TWO));

  // Dense area in 32-byte words. A block is one word for a group of up to 32
  // outputs and two otherwise, so an FC element takes ceil(OUT_CH / 32) words
  // and a GRU's 3 (I + H) elements one or two each.
  wire [3:0] fc_halves = out_ch[8:5] + {3'd0, |out_ch[4:0]};
  wire [TV_CH_W:0] gru_elements = {1'b0, in_ch} + {1'b0, out_ch};
  wire [TV_CH_W+1:0] gru_blocks = {gru_elements, 1'b0} + {1'b0, gru_elements};
  wire gru_wide = (out_ch > TV_DENSE8_HALF_OUTPUTS[TV_CH_W-1:0]);
  wire [TV_SCHED_DENSE_W-1:0] fc_words = fc_halves * in_ch;
  wire [TV_SCHED_DENSE_W-1:0] gru_words = {1'b0, gru_blocks} << gru_wide;

  // Previous slot of the ring, (wp - 1) mod R. R is at most 64, so the last
  // slot fits the pointer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_RING_DEPTH_W-1:0] last_slot = depth - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TV_RING_SLOT_W-1:0] prev_wp = (wp == {TV_RING_SLOT_W{1'b0}}) ?
      last_slot[TV_RING_SLOT_W-1:0] : wp - 1'b1;

  // A legal ring ends below word 768, so the offset keeps its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_SCHED_OFFSET_W-1:0] prev_product = prev_wp * words;
  /* verilator lint_on UNUSEDSIGNAL */

  reg fields_ok_s2;
  reg gru_s2;
  reg [TV_SCHED_DENSE_W-1:0] dense_words_s2;
  reg [TV_SCHED_SUM_W-1:0] p_end_s2;
  reg [TV_ACT_ADDR_W-1:0] prev_offset_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_ok_s2 <= 1'b0;
      gru_s2 <= 1'b0;
      dense8_s2 <= 1'b0;
      dense_words_s2 <= {TV_SCHED_DENSE_W{1'b0}};
      p_end_s2 <= {TV_SCHED_SUM_W{1'b0}};
      prev_offset_s2 <= {TV_ACT_ADDR_W{1'b0}};
    end else if (valid) begin
      fields_ok_s2 <= clamp_ok && w8_ok && gru_ok && (!stream || ring_ok);
      gru_s2 <= is_gru;
      dense8_s2 <= w8 && (is_fc || is_gru);
      dense_words_s2 <= is_gru ? gru_words : fc_words;
      p_end_s2 <= {1'b0, p_offset} + {3'd0, out_ch, 5'd0};
      prev_offset_s2 <= prev_product[TV_ACT_ADDR_W-1:0];
    end
  end

  // Sizes against W_BYTES and the image end
  wire dense_fits = !dense8_s2 || ({1'b0, w_bytes_s2} >= {dense_words_s2, 5'd0});
  wire records_fit = !gru_s2 || (p_end_s2 <= {1'b0, image_limit});

  assign rules_ok = fields_ok_s2 && dense_fits && records_fit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_gru <= 1'b0;
      prev_word <= {TV_ACT_ADDR_W{1'b0}};
    end else begin
      if (restart) begin
        after_gru <= 1'b0;
      end else if (advance) begin
        after_gru <= gru_s2;
      end
      if (advance) begin
        prev_word <= ring_start + prev_offset_s2;
      end
    end
  end

endmodule
