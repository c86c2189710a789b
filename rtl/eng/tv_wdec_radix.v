// One mixed-radix level of the weight position.
// The carry is found by comparing the sum against the precomputed multiples
// of the radix, so the level closes in one cycle without a divider. We reduce
// the weight position and the position after it side by side, which keeps the
// digit register's loop to one add, one compare bank and one subtract.
module tv_wdec_radix #(
    parameter integer DIGIT_W = 5,
    parameter integer SUM_W   = 6
) (
    digit,
    amount,
    step,
    multiples,
    a_digit,
    a_carry,
    b_digit,
    b_inc
);

  `include "tv_wdec_defs.vh"

  input wire [DIGIT_W-1:0] digit;
  input wire [TV_WDEC_SKIP_W-1:0] amount;
  input wire step;
  input wire [TV_WDEC_MULTS*SUM_W-1:0] multiples;
  output wire [DIGIT_W-1:0] a_digit;
  output wire [TV_WDEC_SKIP_W-1:0] a_carry;
  output wire [DIGIT_W-1:0] b_digit;
  output wire b_inc;

  // Largest multiple not above the sum, as carry and remainder
  function [TV_WDEC_CARRY_W+SUM_W-1:0] reduce;
    input [SUM_W-1:0] sum;
    input [TV_WDEC_MULTS*SUM_W-1:0] table_in;
    reg [TV_WDEC_MULTS+1:0] below;
    reg [SUM_W-1:0] base;
    reg [TV_WDEC_CARRY_W-1:0] carry;
    integer k;
    begin
      below = {(TV_WDEC_MULTS + 2) {1'b0}};
      below[0] = 1'b1;
      for (k = 1; k <= TV_WDEC_MULTS; k = k + 1) begin
        below[k] = table_in[(k-1)*SUM_W+:SUM_W] <= sum;
      end
      base  = {SUM_W{1'b0}};
      carry = {TV_WDEC_CARRY_W{1'b0}};
      for (k = 1; k <= TV_WDEC_MULTS; k = k + 1) begin
        if (below[k] && !below[k+1]) begin
          base  = base | table_in[(k-1)*SUM_W+:SUM_W];
          carry = carry | k[TV_WDEC_CARRY_W-1:0];
        end
      end
      reduce = {carry, sum - base};
    end
  endfunction

  wire [SUM_W-1:0] sum_a = {{(SUM_W - DIGIT_W) {1'b0}}, digit} +
      {{(SUM_W - TV_WDEC_SKIP_W) {1'b0}}, amount};
  wire [SUM_W-1:0] sum_b = sum_a + {{(SUM_W - 1) {1'b0}}, step};
  wire [TV_WDEC_CARRY_W+SUM_W-1:0] reduced_a = reduce(sum_a, multiples);
  wire [TV_WDEC_CARRY_W+SUM_W-1:0] reduced_b = reduce(sum_b, multiples);

  // The remainders are below the radix, so their top bits are always zero
  assign a_digit = reduced_a[DIGIT_W-1:0];
  assign a_carry = reduced_a[SUM_W+:TV_WDEC_SKIP_W];
  assign b_digit = reduced_b[DIGIT_W-1:0];
  assign b_inc   = reduced_b[SUM_W+:TV_WDEC_CARRY_W] != reduced_a[SUM_W+:TV_WDEC_CARRY_W];

  // The weight position's own carry never reaches 64
  wire unused_remainder = ^{reduced_a[SUM_W-1:DIGIT_W], reduced_b[SUM_W-1:DIGIT_W]};

endmodule
