// Weighted bin power of one channel.
// The 48-bit bin power is split in halves, and each half is multiplied by the
// Q15 entry weight in the m1 stage. The m2 stage adds the two products and keeps
// the term above the 15 fraction bits for the band accumulator.
module tv_mel_weigh (
    clk,
    bin_power,
    entry_weight,
    term_m2
);

  `include "tv_defs.vh"
  `include "tv_mel_defs.vh"

  localparam integer HalfW = TV_MEL_POWER_W / 2;
  localparam integer WeightedW = TV_MEL_WPROD_W + HalfW;

  input wire clk;
  input wire [TV_MEL_POWER_W-1:0] bin_power;
  input wire [TV_MEL_WEIGHT_W-1:0] entry_weight;
  output reg [TV_MEL_TERM_W-1:0] term_m2;

  reg [TV_MEL_WPROD_W-1:0] high_m1;
  reg [TV_MEL_WPROD_W-1:0] low_m1;

  // The low product bits fall away in the Q15 truncation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WeightedW-1:0] weighted = {high_m1, {HalfW{1'b0}}} + {{HalfW{1'b0}}, low_m1};
  /* verilator lint_on UNUSEDSIGNAL */

  // Products
  always @(posedge clk) begin
    high_m1 <= bin_power[TV_MEL_POWER_W-1:HalfW] * entry_weight;
    low_m1  <= bin_power[HalfW-1:0] * entry_weight;
  end

  // Truncated term
  always @(posedge clk) begin
    term_m2 <= weighted[WeightedW-1-:TV_MEL_TERM_W];
  end

endmodule
