// Canonical signed digit recode of one INT4 weight
module tv_wdec_csd (
    value,
    first_nz,
    first_neg,
    first_shift,
    second_nz,
    second_neg,
    second_shift
);

  `include "tv_defs.vh"

  input wire [3:0] value;
  output reg first_nz;
  output reg first_neg;
  output reg [TV_DIGIT_SHIFT_W-1:0] first_shift;
  output reg second_nz;
  output reg second_neg;
  output reg [TV_DIGIT_SHIFT_W-1:0] second_shift;

  // Larger digit first, -8 is a single digit
  always @(*) begin
    first_nz     = 1'b1;
    first_neg    = 1'b0;
    first_shift  = 2'd0;
    second_nz    = 1'b0;
    second_neg   = 1'b0;
    second_shift = 2'd0;
    case (value)
      4'h0: first_nz = 1'b0;
      4'h1: first_shift = 2'd0;
      4'h2: first_shift = 2'd1;
      4'h3: begin
        first_shift = 2'd2;
        second_nz   = 1'b1;
        second_neg  = 1'b1;
      end
      4'h4: first_shift = 2'd2;
      4'h5: begin
        first_shift = 2'd2;
        second_nz   = 1'b1;
      end
      4'h6: begin
        first_shift  = 2'd3;
        second_nz    = 1'b1;
        second_neg   = 1'b1;
        second_shift = 2'd1;
      end
      4'h7: begin
        first_shift = 2'd3;
        second_nz   = 1'b1;
        second_neg  = 1'b1;
      end
      4'h8: begin
        first_neg   = 1'b1;
        first_shift = 2'd3;
      end
      4'h9: begin
        first_neg   = 1'b1;
        first_shift = 2'd3;
        second_nz   = 1'b1;
      end
      4'hA: begin
        first_neg    = 1'b1;
        first_shift  = 2'd3;
        second_nz    = 1'b1;
        second_shift = 2'd1;
      end
      4'hB: begin
        first_neg   = 1'b1;
        first_shift = 2'd2;
        second_nz   = 1'b1;
        second_neg  = 1'b1;
      end
      4'hC: begin
        first_neg   = 1'b1;
        first_shift = 2'd2;
      end
      4'hD: begin
        first_neg   = 1'b1;
        first_shift = 2'd2;
        second_nz   = 1'b1;
      end
      4'hE: begin
        first_neg   = 1'b1;
        first_shift = 2'd1;
      end
      default: first_neg = 1'b1;
    endcase
  end

endmodule
