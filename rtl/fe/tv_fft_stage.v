// One radix-8 stage of the SDF pipeline: a radix-4 half (butterflies at
// DEPTH and DEPTH/2 with the trivial -j between), the pi/8 rotator, and a
// radix-2 half at DEPTH/4. Control comes from the stream position of the
// sample at the stage input, so the stage needs no state of its own.
module tv_fft_stage #(
    parameter integer IN_W = 18,
    parameter integer ROT_W = 18,
    parameter integer DEPTH = 256,
    parameter integer LOG2_DEPTH = 8
) (
    clk,
    rst_n,
    run,
    position,
    in_re,
    in_im,
    out_re,
    out_im
);

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire [LOG2_DEPTH:0] position;
  input wire [IN_W-1:0] in_re;
  input wire [IN_W-1:0] in_im;
  output wire [ROT_W:0] out_re;
  output wire [ROT_W:0] out_im;


  localparam integer POS_W = LOG2_DEPTH + 1;
  localparam integer OFS_TRIVIAL = DEPTH + 1;
  localparam integer OFS_SECOND = DEPTH + 2;
  localparam integer OFS_ROTATOR = DEPTH + DEPTH / 2 + 3;
  localparam integer OFS_THIRD = DEPTH + DEPTH / 2 + 5;

  wire [POS_W-1:0] position_trivial = position - OFS_TRIVIAL[POS_W-1:0];
  wire [POS_W-2:0] position_second = position[POS_W-2:0] - OFS_SECOND[POS_W-2:0];
  wire [POS_W-1:0] position_rotator = position - OFS_ROTATOR[POS_W-1:0];
  wire [POS_W-3:0] position_third = position[POS_W-3:0] - OFS_THIRD[POS_W-3:0];

  // Butterfly at DEPTH
  wire [IN_W:0] first_re;
  wire [IN_W:0] first_im;

  tv_fft_butterfly #(
      .WIDTH     (IN_W),
      .DEPTH     (DEPTH),
      .LOG2_DEPTH(LOG2_DEPTH)
  ) u_first (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .position(position),
      .in_re   (in_re),
      .in_im   (in_im),
      .out_re  (first_re),
      .out_im  (first_im)
  );

  // Trivial -j on the fourth quarter. It only sees differences, whose range
  // is symmetric, so the negation cannot overflow.
  reg [IN_W:0] trivial_re;
  reg [IN_W:0] trivial_im;
  wire rotate = position_trivial[LOG2_DEPTH] & position_trivial[LOG2_DEPTH-1];

  always @(posedge clk) begin
    if (run) begin
      trivial_re <= rotate ? first_im : first_re;
      trivial_im <= rotate ? -first_re : first_im;
    end
  end

  // Butterfly at DEPTH/2
  wire [IN_W+1:0] second_re;
  wire [IN_W+1:0] second_im;

  tv_fft_butterfly #(
      .WIDTH     (IN_W + 1),
      .DEPTH     (DEPTH / 2),
      .LOG2_DEPTH(LOG2_DEPTH - 1)
  ) u_second (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .position(position_second),
      .in_re   (trivial_re),
      .in_im   (trivial_im),
      .out_re  (second_re),
      .out_im  (second_im)
  );

  // Rotator
  wire odd = position_rotator[LOG2_DEPTH-2];
  wire [ROT_W-1:0] rotated_re;
  wire [ROT_W-1:0] rotated_im;

  tv_fft_rotator #(
      .IN_W (IN_W + 2),
      .OUT_W(ROT_W)
  ) u_rotator (
      .clk    (clk),
      .run    (run),
      .conj   (odd & position_rotator[LOG2_DEPTH]),
      .minus_j(odd & position_rotator[LOG2_DEPTH-1]),
      .in_re  (second_re),
      .in_im  (second_im),
      .out_re (rotated_re),
      .out_im (rotated_im)
  );

  // Butterfly at DEPTH/4
  tv_fft_butterfly #(
      .WIDTH     (ROT_W),
      .DEPTH     (DEPTH / 4),
      .LOG2_DEPTH(LOG2_DEPTH - 2)
  ) u_third (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .position(position_third),
      .in_re   (rotated_re),
      .in_im   (rotated_im),
      .out_re  (out_re),
      .out_im  (out_im)
  );

endmodule
