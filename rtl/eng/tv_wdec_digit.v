// One radix level of the sparse decoder, for both steps of a pair.
// Each step gets its weight position reduced beside the position after its
// escape alone, and the level's digit register follows the second step, which
// a lone step repeats.
module tv_wdec_digit #(
    parameter integer DIGIT_W = 5,
    parameter integer SUM_W   = 6
) (
    clk,
    rst_n,
    restart,
    valid,
    eof,
    skip1,
    escape1,
    step1,
    skip2,
    escape2,
    step2,
    multiples,
    a1_digit,
    a1_carry,
    b1_inc,
    e1_carry,
    a2_digit,
    a2_carry,
    b2_inc,
    e2_carry
);

  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire valid;
  input wire eof;
  input wire [TV_WDEC_SKIP_W-1:0] skip1;
  input wire [TV_WDEC_SKIP_W-1:0] escape1;
  input wire step1;
  input wire [TV_WDEC_SKIP_W-1:0] skip2;
  input wire [TV_WDEC_SKIP_W-1:0] escape2;
  input wire step2;
  input wire [TV_WDEC_MULTS*SUM_W-1:0] multiples;
  output wire [DIGIT_W-1:0] a1_digit;
  output wire [TV_WDEC_SKIP_W-1:0] a1_carry;
  output wire b1_inc;
  output wire [TV_WDEC_SKIP_W-1:0] e1_carry;
  output wire [DIGIT_W-1:0] a2_digit;
  output wire [TV_WDEC_SKIP_W-1:0] a2_carry;
  output wire b2_inc;
  output wire [TV_WDEC_SKIP_W-1:0] e2_carry;

  reg  [DIGIT_W-1:0] digit;
  wire [DIGIT_W-1:0] unused_b1_digit;
  wire [DIGIT_W-1:0] b2_digit;

  // Weight positions
  tv_wdec_radix #(
      .DIGIT_W(DIGIT_W),
      .SUM_W  (SUM_W)
  ) u_step1 (
      .digit    (digit),
      .amount   (skip1),
      .step     (step1),
      .multiples(multiples),
      .a_digit  (a1_digit),
      .a_carry  (a1_carry),
      .b_digit  (unused_b1_digit),
      .b_inc    (b1_inc)
  );

  tv_wdec_radix #(
      .DIGIT_W(DIGIT_W),
      .SUM_W  (SUM_W)
  ) u_step2 (
      .digit    (digit),
      .amount   (skip2),
      .step     (step2),
      .multiples(multiples),
      .a_digit  (a2_digit),
      .a_carry  (a2_carry),
      .b_digit  (b2_digit),
      .b_inc    (b2_inc)
  );

  // Positions after the escapes alone. They tell a weight past the last
  // filter (an error) from an escape that already ended the pass.
  wire [DIGIT_W-1:0] unused_e1_digit;
  wire [DIGIT_W-1:0] unused_e1_next;
  wire unused_e1_inc;
  wire [DIGIT_W-1:0] unused_e2_digit;
  wire [DIGIT_W-1:0] unused_e2_next;
  wire unused_e2_inc;

  tv_wdec_radix #(
      .DIGIT_W(DIGIT_W),
      .SUM_W  (SUM_W)
  ) u_escape1 (
      .digit    (digit),
      .amount   (escape1),
      .step     (1'b0),
      .multiples(multiples),
      .a_digit  (unused_e1_digit),
      .a_carry  (e1_carry),
      .b_digit  (unused_e1_next),
      .b_inc    (unused_e1_inc)
  );

  tv_wdec_radix #(
      .DIGIT_W(DIGIT_W),
      .SUM_W  (SUM_W)
  ) u_escape2 (
      .digit    (digit),
      .amount   (escape2),
      .step     (1'b0),
      .multiples(multiples),
      .a_digit  (unused_e2_digit),
      .a_carry  (e2_carry),
      .b_digit  (unused_e2_next),
      .b_inc    (unused_e2_inc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digit <= {DIGIT_W{1'b0}};
    end else if (restart) begin
      digit <= {DIGIT_W{1'b0}};
    end else if (valid) begin
      digit <= eof ? {DIGIT_W{1'b0}} : b2_digit;
    end
  end

endmodule
