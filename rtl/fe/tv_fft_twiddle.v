// Twiddle multiplier between two radix-8 stages (SIZE = 512 after stage 1,
// 64 after stage 2). The exponent comes from the stream position three cycles
// ahead of the data, the quarter-period ROM and an exact -j rotation give the
// table value, and a two-cycle complex multiply rounds by TV_FFT_TW_SHIFT.
module tv_fft_twiddle #(
    parameter integer IN_W = 19,
    parameter integer OUT_W = 19,
    parameter integer LOG2_SIZE = 9
) (
    clk,
    run,
    position,
    in_re,
    in_im,
    out_re,
    out_im
);

  `include "tv_fft_defs.vh"

  input wire clk;
  input wire run;
  input wire [LOG2_SIZE-1:0] position;
  input wire [IN_W-1:0] in_re;
  input wire [IN_W-1:0] in_im;
  output reg [OUT_W-1:0] out_re;
  output reg [OUT_W-1:0] out_im;

  localparam integer ROM_ADDR_W = LOG2_SIZE - 2;
  localparam integer PROD_W = IN_W + TV_FFT_TW_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam [LOG2_SIZE-1:0] LEAD = 3;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (TV_FFT_TW_SHIFT - 1);

  // Exponent of the sample three cycles ahead
  wire [LOG2_SIZE-1:0] ahead = position + LEAD;
  wire [LOG2_SIZE-4:0] low = ahead[LOG2_SIZE-4:0];
  wire [2:0] column = {ahead[LOG2_SIZE-3], ahead[LOG2_SIZE-2], ahead[LOG2_SIZE-1]};
  wire [LOG2_SIZE-1:0] exponent = low * column;

  reg [ROM_ADDR_W-1:0] index_s1;
  reg [1:0] quadrant_s1;
  reg [1:0] quadrant_s2;

  always @(posedge clk) begin
    if (run) begin
      index_s1 <= exponent[ROM_ADDR_W-1:0];
      quadrant_s1 <= exponent[LOG2_SIZE-1:LOG2_SIZE-2];
      quadrant_s2 <= quadrant_s1;
    end
  end

  // Quarter-period table
  wire [TV_FFT_TW_W-1:0] base_re;
  wire [TV_FFT_TW_W-1:0] base_im;

  generate
    if (LOG2_SIZE == 9) begin : g_rom512
      tv_fft_twiddle_rom512 u_rom (
          .clk (clk),
          .en  (run),
          .addr(index_s1),
          .re  (base_re),
          .im  (base_im)
      );
    end else begin : g_rom64
      tv_fft_twiddle_rom64 u_rom (
          .clk (clk),
          .en  (run),
          .addr(index_s1),
          .re  (base_re),
          .im  (base_im)
      );
    end
  endgenerate

  // Quadrant by exact -j rotations. Table entries stay inside +-(2^17 - 2),
  // so the negations cannot overflow.
  reg signed [TV_FFT_TW_W-1:0] table_re;
  reg signed [TV_FFT_TW_W-1:0] table_im;

  always @(posedge clk) begin
    if (run) begin
      case (quadrant_s2)
        2'd0: begin
          table_re <= base_re;
          table_im <= base_im;
        end
        2'd1: begin
          table_re <= base_im;
          table_im <= -base_re;
        end
        2'd2: begin
          table_re <= -base_re;
          table_im <= -base_im;
        end
        default: begin
          table_re <= -base_im;
          table_im <= base_re;
        end
      endcase
    end
  end

  // Complex multiply, products then sums
  wire signed [  IN_W-1:0] x = in_re;
  wire signed [  IN_W-1:0] y = in_im;
  reg signed  [PROD_W-1:0] xc_s1;
  reg signed  [PROD_W-1:0] yd_s1;
  reg signed  [PROD_W-1:0] xd_s1;
  reg signed  [PROD_W-1:0] yc_s1;

  always @(posedge clk) begin
    if (run) begin
      xc_s1 <= x * table_re;
      yd_s1 <= y * table_im;
      xd_s1 <= x * table_im;
      yc_s1 <= y * table_re;
    end
  end

  // The rounded value always fits OUT_W bits, so the top bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rounded_re = ($signed({xc_s1[PROD_W-1], xc_s1}) - yd_s1) + HALF;
  wire signed [SUM_W-1:0] rounded_im = ($signed({xd_s1[PROD_W-1], xd_s1}) + yc_s1) + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (run) begin
      out_re <= rounded_re[TV_FFT_TW_SHIFT+OUT_W-1:TV_FFT_TW_SHIFT];
      out_im <= rounded_im[TV_FFT_TW_SHIFT+OUT_W-1:TV_FFT_TW_SHIFT];
    end
  end

endmodule
