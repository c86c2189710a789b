// Biased pi/8 rotator of one radix-8 stage.
// Every sample is multiplied by g = 169 + 70j, conj g, -j g or -j conj g with
// constant shift-and-add products, then rounded half up by TV_FFT_ROT_SHIFT.
// The first cycle forms the four partial products, the second combines and
// rounds them.
module tv_fft_rotator #(
    parameter integer IN_W  = 20,
    parameter integer OUT_W = 18
) (
    clk,
    run,
    conj,
    minus_j,
    in_re,
    in_im,
    out_re,
    out_im
);

  `include "tv_fft_defs.vh"

  input wire clk;
  input wire run;
  input wire conj;
  input wire minus_j;
  input wire [IN_W-1:0] in_re;
  input wire [IN_W-1:0] in_im;
  output reg [OUT_W-1:0] out_re;
  output reg [OUT_W-1:0] out_im;

  localparam integer PROD_W = IN_W + 8;
  localparam signed [PROD_W-1:0] HALF = 1 <<< (TV_FFT_ROT_SHIFT - 1);

  wire signed [PROD_W-1:0] x = {{(PROD_W - IN_W) {in_re[IN_W-1]}}, in_re};
  wire signed [PROD_W-1:0] y = {{(PROD_W - IN_W) {in_im[IN_W-1]}}, in_im};

  reg signed [PROD_W-1:0] ax_s1;
  reg signed [PROD_W-1:0] ay_s1;
  reg signed [PROD_W-1:0] bx_s1;
  reg signed [PROD_W-1:0] by_s1;
  reg conj_s1;
  reg minus_j_s1;

  // Partial products, 169 = 128 + 32 + 8 + 1 and 70 = 64 + 8 - 2
  always @(posedge clk) begin
    if (run) begin
      ax_s1 <= ((x <<< 7) + (x <<< 5)) + ((x <<< 3) + x);
      ay_s1 <= ((y <<< 7) + (y <<< 5)) + ((y <<< 3) + y);
      bx_s1 <= ((x <<< 6) + (x <<< 3)) - (x <<< 1);
      by_s1 <= ((y <<< 6) + (y <<< 3)) - (y <<< 1);
      conj_s1 <= conj;
      minus_j_s1 <= minus_j;
    end
  end

  // Combine for the selected factor
  reg signed [PROD_W-1:0] product_re;
  reg signed [PROD_W-1:0] product_im;

  always @(*) begin
    case ({
      conj_s1, minus_j_s1
    })
      2'b00: begin
        product_re = ax_s1 - by_s1;
        product_im = bx_s1 + ay_s1;
      end
      2'b10: begin
        product_re = ax_s1 + by_s1;
        product_im = ay_s1 - bx_s1;
      end
      2'b01: begin
        product_re = bx_s1 + ay_s1;
        product_im = by_s1 - ax_s1;
      end
      default: begin
        product_re = ay_s1 - bx_s1;
        product_im = -ax_s1 - by_s1;
      end
    endcase
  end

  // The rounded value always fits OUT_W bits, so the top bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] rounded_re = product_re + HALF;
  wire signed [PROD_W-1:0] rounded_im = product_im + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (run) begin
      out_re <= rounded_re[TV_FFT_ROT_SHIFT+OUT_W-1:TV_FFT_ROT_SHIFT];
      out_im <= rounded_im[TV_FFT_ROT_SHIFT+OUT_W-1:TV_FFT_ROT_SHIFT];
    end
  end

endmodule
