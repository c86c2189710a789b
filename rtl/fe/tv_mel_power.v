// Bin power of both channels and the eight-deep bin queue behind it
module tv_mel_power (
    clk,
    rst_n,
    fft_bin_valid,
    mel_bin_ready,
    fft_bin_index,
    fft_bin_last,
    fft_bin_re0,
    fft_bin_im0,
    fft_bin_re1,
    fft_bin_im1,
    fft_bin_exp0,
    fft_bin_exp1,
    bin_valid,
    bin_pop,
    bin_index,
    bin_last,
    bin_exp0,
    bin_exp1,
    bin_power0,
    bin_power1
);

  `include "tv_defs.vh"
  `include "tv_mel_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire fft_bin_valid;
  output wire mel_bin_ready;
  input wire [TV_BIN_W-1:0] fft_bin_index;
  input wire fft_bin_last;
  input wire [TV_SPEC_W-1:0] fft_bin_re0;
  input wire [TV_SPEC_W-1:0] fft_bin_im0;
  input wire [TV_SPEC_W-1:0] fft_bin_re1;
  input wire [TV_SPEC_W-1:0] fft_bin_im1;
  input wire [TV_EXP_W-1:0] fft_bin_exp0;
  input wire [TV_EXP_W-1:0] fft_bin_exp1;
  output wire bin_valid;
  input wire bin_pop;
  output wire [8:0] bin_index;
  output wire bin_last;
  output wire [3:0] bin_exp0;
  output wire [3:0] bin_exp1;
  output wire [47:0] bin_power0;
  output wire [47:0] bin_power1;

  localparam integer TagW = TV_BIN_W + 1 + 2 * TV_EXP_W;
  localparam integer EntryW = TagW + 2 * TV_MEL_POWER_W;

  reg     [TV_MEL_BINQ_ADDR_W:0] occupancy;
  wire                           accept = fft_bin_valid & mel_bin_ready;

  reg                            valid_s1;
  reg                            valid_s2;
  reg                            valid_s3;
  reg                            valid_s4;
  reg     [            TagW-1:0] tag_s1;
  reg     [            TagW-1:0] tag_s2;
  reg     [            TagW-1:0] tag_s3;
  reg     [            TagW-1:0] tag_s4;

  reg     [    TV_MEL_MAG_W-1:0] magnitude_s1                           [0:3];
  reg     [   TV_MEL_PART_W-1:0] high_s2                                [0:3];
  reg     [   TV_MEL_PART_W-1:0] low_s2                                 [0:3];
  reg     [  TV_MEL_POWER_W-1:0] square_s3                              [0:3];
  reg     [  TV_MEL_POWER_W-1:0] power0_s4;
  reg     [  TV_MEL_POWER_W-1:0] power1_s4;

  wire    [    TV_MEL_MAG_W-1:0] component                              [0:3];
  wire    [          EntryW-1:0] queue_data;
  // The level duplicates the occupancy count and is left to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [TV_MEL_BINQ_ADDR_W:0] queue_level;
  wire                           queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                        lane;

  assign component[0]  = fft_bin_re0;
  assign component[1]  = fft_bin_im0;
  assign component[2]  = fft_bin_re1;
  assign component[3]  = fft_bin_im1;

  // Room for the bins already in the pipeline
  assign mel_bin_ready = (occupancy != TV_MEL_BINQ_DEPTH[TV_MEL_BINQ_ADDR_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= {(TV_MEL_BINQ_ADDR_W + 1) {1'b0}};
    end else if (accept && !bin_pop) begin
      occupancy <= occupancy + 1'b1;
    end else if (!accept && bin_pop) begin
      occupancy <= occupancy - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= accept;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // Magnitudes
  always @(posedge clk) begin
    tag_s1 <= {fft_bin_exp1, fft_bin_exp0, fft_bin_last, fft_bin_index};
    for (lane = 0; lane < 4; lane = lane + 1) begin
      magnitude_s1[lane] <= component[lane][23] ? (~component[lane] + 1'b1) : component[lane];
    end
  end

  // Partial products against both halves
  always @(posedge clk) begin
    tag_s2 <= tag_s1;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      high_s2[lane] <= magnitude_s1[lane] * magnitude_s1[lane][23:12];
      low_s2[lane]  <= magnitude_s1[lane] * magnitude_s1[lane][11:0];
    end
  end

  // Squares
  always @(posedge clk) begin
    tag_s3 <= tag_s2;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      square_s3[lane] <= {high_s2[lane], 12'd0} + {12'd0, low_s2[lane]};
    end
  end

  // Powers
  always @(posedge clk) begin
    tag_s4 <= tag_s3;
    power0_s4 <= square_s3[0] + square_s3[1];
    power1_s4 <= square_s3[2] + square_s3[3];
  end

  tv_fifo #(
      .WIDTH (EntryW),
      .DEPTH (TV_MEL_BINQ_DEPTH),
      .ADDR_W(TV_MEL_BINQ_ADDR_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s4),
      .push_ready(queue_push_ready),
      .push_data ({power1_s4, power0_s4, tag_s4}),
      .pop_valid (bin_valid),
      .pop_ready (bin_pop),
      .pop_data  (queue_data),
      .level     (queue_level)
  );

  assign bin_index  = queue_data[TV_BIN_W-1:0];
  assign bin_last   = queue_data[TV_BIN_W];
  assign bin_exp0   = queue_data[TV_BIN_W+1+:TV_EXP_W];
  assign bin_exp1   = queue_data[TV_BIN_W+1+TV_EXP_W+:TV_EXP_W];
  assign bin_power0 = queue_data[TagW+:TV_MEL_POWER_W];
  assign bin_power1 = queue_data[TagW+TV_MEL_POWER_W+:TV_MEL_POWER_W];

endmodule
