// 512-point FFT of the two-channel frame and the split into both channels'
// spectra. A frame enters as 512 consecutive samples and the pipeline then
// runs without a stall until its last result is in the reorder memory. Every
// control signal inside the pipeline is decoded from one sample counter, and
// nothing in the datapath needs a reset.
module tv_fft (
    clk,
    rst_n,
    fft_in_ready,
    pcm_frame_valid,
    pcm_frame_first,
    pcm_frame_last,
    pcm_frame_re,
    pcm_frame_im,
    pcm_frame_exp0,
    pcm_frame_exp1,
    fft_bin_valid,
    mel_bin_ready,
    fft_bin_index,
    fft_bin_last,
    fft_bin_re0,
    fft_bin_im0,
    fft_bin_re1,
    fft_bin_im1,
    fft_bin_exp0,
    fft_bin_exp1
);

  `include "tv_defs.vh"
  `include "tv_fft_defs.vh"

  input wire clk;
  input wire rst_n;
  output wire fft_in_ready;
  input wire pcm_frame_valid;
  input wire pcm_frame_first;

  // The frame length is fixed, so the sample counter marks the end. The

  // bound checker watches this flag.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire pcm_frame_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TV_FFT_IN_W-1:0] pcm_frame_re;
  input wire [TV_FFT_IN_W-1:0] pcm_frame_im;
  input wire [TV_EXP_W-1:0] pcm_frame_exp0;
  input wire [TV_EXP_W-1:0] pcm_frame_exp1;
  output wire fft_bin_valid;
  input wire mel_bin_ready;
  output wire [TV_BIN_W-1:0] fft_bin_index;
  output wire fft_bin_last;
  output wire [TV_SPEC_W-1:0] fft_bin_re0;
  output wire [TV_SPEC_W-1:0] fft_bin_im0;
  output wire [TV_SPEC_W-1:0] fft_bin_re1;
  output wire [TV_SPEC_W-1:0] fft_bin_im1;
  output wire [TV_EXP_W-1:0] fft_bin_exp0;
  output wire [TV_EXP_W-1:0] fft_bin_exp1;

  localparam integer LAST_SAMPLE = TV_WINDOW - 1;

  // Frame control
  reg alive;
  reg run;
  reg pending;
  reg [TV_FFT_COUNT_W-1:0] count;
  reg [TV_EXP_W-1:0] frame_exp0;
  reg [TV_EXP_W-1:0] frame_exp1;
  wire reading;
  wire drained;

  assign fft_in_ready = alive & ~run & ~pending & ~reading;
  wire start = fft_in_ready & pcm_frame_valid & pcm_frame_first;
  wire finish = run & (count == TV_FFT_OFS_END[TV_FFT_COUNT_W-1:0]);
  wire split_start = pending & ~reading & drained;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      run <= 1'b0;
      pending <= 1'b0;
      count <= {TV_FFT_COUNT_W{1'b0}};
      frame_exp0 <= {TV_EXP_W{1'b0}};
      frame_exp1 <= {TV_EXP_W{1'b0}};
    end else begin
      alive <= 1'b1;
      if (start) begin
        run <= 1'b1;
        count <= {TV_FFT_COUNT_W{1'b0}};
        frame_exp0 <= pcm_frame_exp0;
        frame_exp1 <= pcm_frame_exp1;
      end else if (finish) begin
        run <= 1'b0;
      end else if (run) begin
        count <= count + 1'b1;
      end
      if (finish) begin
        pending <= 1'b1;
      end else if (split_start) begin
        pending <= 1'b0;
      end
    end
  end

  // Input register, zero once the frame has passed
  reg [TV_FFT_IN_W-1:0] in_re;
  reg [TV_FFT_IN_W-1:0] in_im;
  wire load = start | (run & (count < LAST_SAMPLE[TV_FFT_COUNT_W-1:0]));

  always @(posedge clk) begin
    if (start | run) begin
      in_re <= load ? pcm_frame_re : {TV_FFT_IN_W{1'b0}};
      in_im <= load ? pcm_frame_im : {TV_FFT_IN_W{1'b0}};
    end
  end

  // Stream position at each point of the pipeline
  wire [8:0] position_tw1 = count[8:0] - TV_FFT_OFS_TW1[8:0];
  wire [5:0] position_stage2 = count[5:0] - TV_FFT_OFS_STAGE2[5:0];
  wire [5:0] position_tw2 = count[5:0] - TV_FFT_OFS_TW2[5:0];
  wire [2:0] position_stage3 = count[2:0] - TV_FFT_OFS_STAGE3[2:0];
  wire [8:0] position_z = count[8:0] - TV_FFT_OFS_Z[8:0];

  // Stage 1 and the 512th-root twiddle
  wire [TV_FFT_ROT1_W:0] stage1_re;
  wire [TV_FFT_ROT1_W:0] stage1_im;
  wire [TV_FFT_DATA_W-1:0] tw1_re;
  wire [TV_FFT_DATA_W-1:0] tw1_im;

  tv_fft_stage #(
      .IN_W      (TV_FFT_IN_W),
      .ROT_W     (TV_FFT_ROT1_W),
      .DEPTH     (256),
      .LOG2_DEPTH(8)
  ) u_stage1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .position(count[8:0]),
      .in_re   (in_re),
      .in_im   (in_im),
      .out_re  (stage1_re),
      .out_im  (stage1_im)
  );

  tv_fft_twiddle #(
      .IN_W     (TV_FFT_ROT1_W + 1),
      .OUT_W    (TV_FFT_DATA_W),
      .LOG2_SIZE(9)
  ) u_twiddle1 (
      .clk     (clk),
      .run     (run),
      .position(position_tw1),
      .in_re   (stage1_re),
      .in_im   (stage1_im),
      .out_re  (tw1_re),
      .out_im  (tw1_im)
  );

  // Stage 2 and the 64th-root twiddle
  wire [TV_FFT_ROT_W:0] stage2_re;
  wire [TV_FFT_ROT_W:0] stage2_im;
  wire [TV_FFT_DATA_W-1:0] tw2_re;
  wire [TV_FFT_DATA_W-1:0] tw2_im;

  tv_fft_stage #(
      .IN_W      (TV_FFT_DATA_W),
      .ROT_W     (TV_FFT_ROT_W),
      .DEPTH     (32),
      .LOG2_DEPTH(5)
  ) u_stage2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .position(position_stage2),
      .in_re   (tw1_re),
      .in_im   (tw1_im),
      .out_re  (stage2_re),
      .out_im  (stage2_im)
  );

  tv_fft_twiddle #(
      .IN_W     (TV_FFT_ROT_W + 1),
      .OUT_W    (TV_FFT_DATA_W),
      .LOG2_SIZE(6)
  ) u_twiddle2 (
      .clk     (clk),
      .run     (run),
      .position(position_tw2),
      .in_re   (stage2_re),
      .in_im   (stage2_im),
      .out_re  (tw2_re),
      .out_im  (tw2_im)
  );

  // Stage 3
  wire [TV_FFT_Z_W-1:0] z_re;
  wire [TV_FFT_Z_W-1:0] z_im;

  tv_fft_stage #(
      .IN_W      (TV_FFT_DATA_W),
      .ROT_W     (TV_FFT_ROT_W),
      .DEPTH     (4),
      .LOG2_DEPTH(2)
  ) u_stage3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .position(position_stage3),
      .in_re   (tw2_re),
      .in_im   (tw2_im),
      .out_re  (z_re),
      .out_im  (z_im)
  );

  // Reorder memory and split
  tv_fft_split u_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_en      (run & (count >= TV_FFT_OFS_Z[TV_FFT_COUNT_W-1:0])),
      .write_position(position_z),
      .write_re      (z_re),
      .write_im      (z_im),
      .start         (split_start),
      .start_exp0    (frame_exp0),
      .start_exp1    (frame_exp1),
      .reading       (reading),
      .drained       (drained),
      .fft_bin_valid (fft_bin_valid),
      .mel_bin_ready (mel_bin_ready),
      .fft_bin_index (fft_bin_index),
      .fft_bin_last  (fft_bin_last),
      .fft_bin_re0   (fft_bin_re0),
      .fft_bin_im0   (fft_bin_im0),
      .fft_bin_re1   (fft_bin_re1),
      .fft_bin_im1   (fft_bin_im1),
      .fft_bin_exp0  (fft_bin_exp0),
      .fft_bin_exp1  (fft_bin_exp1)
  );

endmodule
