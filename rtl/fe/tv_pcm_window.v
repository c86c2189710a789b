// Block-exponent shift and Hann multiply of one channel, three stages
module tv_pcm_window (
    clk,
    in_sample,
    exponent,
    coef,
    out_sample
);

  `include "tv_defs.vh"
  `include "tv_pcm_defs.vh"

  input wire clk;
  input wire [16:0] in_sample;
  input wire [3:0] exponent;
  input wire [16:0] coef;
  output reg [17:0] out_sample;

  reg signed [16:0] shifted_s1;
  reg [TV_PCM_HANN_W-1:0] coef_s1;
  reg signed [TV_PCM_WIN_PROD_W-1:0] product_s2;

  wire signed [16:0] shifted = $signed(in_sample) <<< exponent;
  wire signed [TV_PCM_WIN_PROD_W-1:0] product = shifted_s1 * $signed({1'b0, coef_s1});
  // The rounded value always fits 18 bits, so the top bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TV_PCM_WIN_PROD_W-1:0] rounded = product_s2 + 35'sd16384;
  /* verilator lint_on UNUSEDSIGNAL */

  // Normalize
  always @(posedge clk) begin
    shifted_s1 <= shifted;
    coef_s1 <= coef;
  end

  // Hann multiply
  always @(posedge clk) begin
    product_s2 <= product;
  end

  // Round to the FFT input width
  always @(posedge clk) begin
    out_sample <= rounded[32:15];
  end

endmodule
