// Non-adjacent form of one INT8 weight, one digit slot per bit pair.
// With x the sign-extended weight, the digits are the bits where 3x and x
// differ, taken one place up: + where 3x has the bit and - where x has it.
// The result never has two adjacent digits, so each pair holds at most one.
module tv_wdec_recode8 (
    value,
    pair_nz,
    pair_neg,
    pair_odd
);

  `include "tv_defs.vh"

  localparam integer PAIRS = TV_DENSE8_CYCLES;

  input wire [7:0] value;
  output wire [PAIRS-1:0] pair_nz;
  output wire [PAIRS-1:0] pair_neg;
  output wire [PAIRS-1:0] pair_odd;

  wire [9:0] single = {{2{value[7]}}, value};
  wire [9:0] triple = single + {single[8:0], 1'b0};
  wire [9:0] differ = triple ^ single;
  wire [7:0] plus = triple[8:1] & differ[8:1];
  wire [7:0] minus = single[8:1] & differ[8:1];
  wire unused_ends = ^{single[9], triple[9], differ[9], differ[0]};

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      assign pair_nz[pair]  = plus[2*pair] | plus[2*pair+1] | minus[2*pair] | minus[2*pair+1];
      assign pair_neg[pair] = minus[2*pair] | minus[2*pair+1];
      assign pair_odd[pair] = plus[2*pair+1] | minus[2*pair+1];
    end
  endgenerate

endmodule
