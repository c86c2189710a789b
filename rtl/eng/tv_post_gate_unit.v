// One unit of the GRU gate stage.
// A gate value from the requantizer either goes to the sigmoid table, two
// cycles after it arrives, or, for an NX value a, through the candidate and
// the mix: s = 256 a + r b, n = tanh((s + 512) >> 10) and
// h' = n + ((z (h - n) + 128) >> 8), five cycles after it arrives.
module tv_post_gate_unit (
    clk,
    value_g0,
    r_g1,
    b_g1,
    z_g1,
    h_g1,
    sigmoid_g2,
    h_next_g5
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  input wire clk;
  input wire [TV_GATE_W-1:0] value_g0;

  // Unit state, read in the cycle after the NX value arrives
  input wire [TV_GATE_SIG_W-1:0] r_g1;
  input wire [TV_GATE_W-1:0] b_g1;
  input wire [TV_GATE_SIG_W-1:0] z_g1;
  input wire [TV_ACT_W-1:0] h_g1;

  output reg [TV_GATE_SIG_W-1:0] sigmoid_g2;
  output reg [TV_ACT_W-1:0] h_next_g5;

  localparam [TV_GATE_TAB_ADDR_W-1:0] TABLE_LAST = {TV_GATE_TAB_ADDR_W{1'b1}};

  // Sigmoid index: (v + 2) >> 2, then sign and saturated magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TV_GATE_W:0] sigmoid_sum = $signed({value_g0[TV_GATE_W-1], value_g0}) + 13'sd2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TV_GATE_W-2:0] sigmoid_index = sigmoid_sum[TV_GATE_W:2];
  wire sigmoid_negative = sigmoid_index[TV_GATE_W-2];
  wire [TV_GATE_W-2:0] sigmoid_magnitude = sigmoid_negative ? -sigmoid_index : sigmoid_index;
  wire sigmoid_saturate = |sigmoid_magnitude[TV_GATE_W-2:TV_GATE_TAB_ADDR_W];

  reg [TV_GATE_TAB_ADDR_W-1:0] sigmoid_addr_g1;
  reg sigmoid_negative_g1;

  always @(posedge clk) begin
    sigmoid_addr_g1 <= sigmoid_saturate ? TABLE_LAST : sigmoid_magnitude[TV_GATE_TAB_ADDR_W-1:0];
    sigmoid_negative_g1 <= sigmoid_negative;
  end

  wire [TV_GATE_SIG_W-1:0] sigmoid_table;

  tv_gate_sigmoid_rom u_sigmoid (
      .index(sigmoid_addr_g1),
      .value(sigmoid_table)
  );

  // 256 - TS wraps to the right 8-bit value, because TS is at least 128
  always @(posedge clk) begin
    sigmoid_g2 <= sigmoid_negative_g1 ? (~sigmoid_table + 1'b1) : sigmoid_table;
  end

  // Candidate operands
  reg [TV_GATE_W-1:0] a_g1;

  always @(posedge clk) begin
    a_g1 <= value_g0;
  end

  reg signed [TV_POST_GATE_PROD_W-1:0] product_g2;
  reg [TV_GATE_W-1:0] a_g2;
  reg [TV_GATE_SIG_W-1:0] z_g2;
  reg [TV_ACT_W-1:0] h_g2;

  always @(posedge clk) begin
    product_g2 <= $signed({1'b0, r_g1}) * $signed(b_g1);
    a_g2       <= a_g1;
    z_g2       <= z_g1;
    h_g2       <= h_g1;
  end

  // Tanh index: (s + 512) >> 10, exact sum rounded once
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TV_POST_GATE_SUM_W-1:0] sum_g2 = $signed(
      {a_g2[TV_GATE_W-1], a_g2, 8'd0}
  ) + product_g2 + 21'sd512;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TV_POST_GATE_TIDX_W-1:0] tanh_index = sum_g2[TV_POST_GATE_SUM_W-1:10];
  wire tanh_negative = tanh_index[TV_POST_GATE_TIDX_W-1];
  wire [TV_POST_GATE_TIDX_W-1:0] tanh_magnitude = tanh_negative ? -tanh_index : tanh_index;
  wire tanh_saturate = |tanh_magnitude[TV_POST_GATE_TIDX_W-1:TV_GATE_TAB_ADDR_W];

  reg [TV_GATE_TAB_ADDR_W-1:0] tanh_addr_g3;
  reg tanh_negative_g3;
  reg [TV_GATE_SIG_W-1:0] z_g3;
  reg [TV_ACT_W-1:0] h_g3;

  always @(posedge clk) begin
    tanh_addr_g3     <= tanh_saturate ? TABLE_LAST : tanh_magnitude[TV_GATE_TAB_ADDR_W-1:0];
    tanh_negative_g3 <= tanh_negative;
    z_g3             <= z_g2;
    h_g3             <= h_g2;
  end

  wire [TV_GATE_TANH_W-1:0] tanh_table;

  tv_gate_tanh_rom u_tanh (
      .index(tanh_addr_g3),
      .value(tanh_table)
  );

  wire [TV_ACT_W-1:0] tanh_positive = {1'b0, tanh_table};

  reg [TV_ACT_W-1:0] n_g4;
  reg [TV_GATE_SIG_W-1:0] z_g4;
  reg [TV_ACT_W-1:0] h_g4;

  always @(posedge clk) begin
    n_g4 <= tanh_negative_g3 ? -tanh_positive : tanh_positive;
    z_g4 <= z_g3;
    h_g4 <= h_g3;
  end

  // Mix: h' lies between n and h, so its low byte is the whole result
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TV_ACT_W:0] difference = $signed(
      {h_g4[TV_ACT_W-1], h_g4}
  ) - $signed(
      {n_g4[TV_ACT_W-1], n_g4}
  );
  wire signed [TV_POST_GATE_MIX_W-1:0] mix = $signed({1'b0, z_g4}) * difference + 18'sd128;
  wire signed [TV_POST_GATE_MIX_W-9:0] mix_step = mix[TV_POST_GATE_MIX_W-1:8];
  wire [TV_POST_GATE_MIX_W-9:0] h_next = {{(TV_POST_GATE_MIX_W - 8 - TV_ACT_W) {n_g4[TV_ACT_W-1]}},
      n_g4} + mix_step;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    h_next_g5 <= h_next[TV_ACT_W-1:0];
  end

endmodule
