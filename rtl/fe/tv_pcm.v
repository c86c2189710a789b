// PCM ingress, sample ring and frame readout.
// Beats pass an eight-entry FIFO and the pre-emphasis pipeline into a
// one-port ring of 1024 two-channel entries. Every 256th sample makes a frame
// pending with the block exponents of its window, and the readout streams the
// 512 windowed samples to tv_fft at one per cycle.
module tv_pcm (
    clk,
    rst_n,
    tvalid,
    tready,
    tdata,
    reg_run,
    reg_preemph_en,
    reg_preemph_coef,
    fft_in_ready,
    pcm_frame_valid,
    pcm_frame_first,
    pcm_frame_last,
    pcm_frame_re,
    pcm_frame_im,
    pcm_frame_exp0,
    pcm_frame_exp1
);

  `include "tv_defs.vh"
  `include "tv_pcm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tvalid;
  output wire tready;
  input wire [31:0] tdata;
  input wire reg_run;
  input wire reg_preemph_en;
  input wire [15:0] reg_preemph_coef;
  input wire fft_in_ready;
  output reg pcm_frame_valid;
  output reg pcm_frame_first;
  output reg pcm_frame_last;
  output wire [TV_FFT_IN_W-1:0] pcm_frame_re;
  output wire [TV_FFT_IN_W-1:0] pcm_frame_im;
  output reg [TV_EXP_W-1:0] pcm_frame_exp0;
  output reg [TV_EXP_W-1:0] pcm_frame_exp1;

  // Ingress FIFO
  wire fifo_push_ready;
  wire fifo_pop_valid;
  wire [TV_AXIS_DATA_W-1:0] fifo_pop_data;
  // Levels and the pending queue's ready are for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_PCM_FIFO_ADDR_W:0] fifo_level;
  wire [TV_PCM_EXPQ_ADDR_W:0] expq_level;
  wire expq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write pipeline
  reg [7:0] pop_count;
  reg [1:0] hops_ahead;
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg last_s1;
  reg last_s2;
  reg last_s3;
  wire [16:0] sample0_s3;
  wire [16:0] sample1_s3;
  reg [TV_PCM_RING_ADDR_W-1:0] write_position;

  // Pending frames
  wire exp_valid;
  wire [3:0] exp0;
  wire [3:0] exp1;
  wire expq_valid;
  wire [7:0] expq_data;

  // Readout
  reg first_frame;
  reg [1:0] frame_slot;
  reg [1:0] read_slot;
  reg read_active;
  reg [TV_PCM_INDEX_W-1:0] read_index;
  reg zero_half;
  reg valid_r1;
  reg first_r1;
  reg last_r1;
  reg zero_r1;
  reg valid_r2;
  reg first_r2;
  reg last_r2;
  reg [16:0] sample0_r2;
  reg [16:0] sample1_r2;
  reg [TV_PCM_HANN_W-1:0] coef_r2;
  reg valid_r3;
  reg first_r3;
  reg last_r3;
  reg valid_r4;
  reg first_r4;
  reg last_r4;
  wire [TV_PCM_HANN_W-1:0] hann_coef;
  wire [TV_PCM_HANN_ADDR_W-1:0] hann_addr;

  // Ring port
  wire ring_en;
  wire ring_we;
  wire [TV_PCM_RING_ADDR_W-1:0] ring_addr;
  wire [TV_PCM_RING_W-1:0] ring_rdata;

  wire pipe_busy = valid_s1 | valid_s2 | valid_s3;
  wire readout_busy = read_active | valid_r1 | valid_r2 | valid_r3 | valid_r4;
  wire pop_allowed = !read_active && (hops_ahead != TV_PCM_MAX_PENDING[1:0]);
  wire pop_fire = fifo_pop_valid & pop_allowed;
  wire start_frame = expq_valid && fft_in_ready && !readout_busy && !pipe_busy &&
      (!fifo_pop_valid || hops_ahead == TV_PCM_MAX_PENDING[1:0]);
  wire read_done = read_active && (read_index == TV_PCM_LAST_INDEX);

  assign tready = rst_n & reg_run & fifo_push_ready;

  tv_fifo #(
      .WIDTH (TV_AXIS_DATA_W),
      .DEPTH (TV_PCM_FIFO_DEPTH),
      .ADDR_W(TV_PCM_FIFO_ADDR_W)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tvalid & tready),
      .push_ready(fifo_push_ready),
      .push_data (tdata),
      .pop_valid (fifo_pop_valid),
      .pop_ready (pop_allowed),
      .pop_data  (fifo_pop_data),
      .level     (fifo_level)
  );

  // Pop side counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_count  <= 8'd0;
      hops_ahead <= 2'd0;
    end else begin
      if (pop_fire) begin
        pop_count <= pop_count + 1'b1;
      end
      if (pop_fire && pop_count == 8'd255) begin
        hops_ahead <= hops_ahead + 1'b1;
      end else if (start_frame) begin
        hops_ahead <= hops_ahead - 1'b1;
      end
    end
  end

  // Write pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      last_s1 <= 1'b0;
      last_s2 <= 1'b0;
      last_s3 <= 1'b0;
      write_position <= {TV_PCM_RING_ADDR_W{1'b0}};
    end else begin
      valid_s1 <= pop_fire;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      last_s1  <= pop_fire && pop_count == 8'd255;
      last_s2  <= last_s1;
      last_s3  <= last_s2;
      if (valid_s3) begin
        write_position <= write_position + 1'b1;
      end
    end
  end

  // Pre-emphasis
  tv_pcm_preemph u_preemph0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pop_fire),
      .in_sample (fifo_pop_data[15:0]),
      .enable    (reg_preemph_en),
      .coef      (reg_preemph_coef),
      .out_sample(sample0_s3)
  );

  tv_pcm_preemph u_preemph1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pop_fire),
      .in_sample (fifo_pop_data[31:16]),
      .enable    (reg_preemph_en),
      .coef      (reg_preemph_coef),
      .out_sample(sample1_s3)
  );

  // Peaks and exponents
  tv_pcm_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_s3),
      .in_last   (last_s3),
      .in_sample0(sample0_s3),
      .in_sample1(sample1_s3),
      .exp_valid (exp_valid),
      .exp0      (exp0),
      .exp1      (exp1)
  );

  tv_fifo #(
      .WIDTH (8),
      .DEPTH (TV_PCM_EXPQ_DEPTH),
      .ADDR_W(TV_PCM_EXPQ_ADDR_W)
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(exp_valid),
      .push_ready(expq_push_ready),
      .push_data ({exp1, exp0}),
      .pop_valid (expq_valid),
      .pop_ready (start_frame),
      .pop_data  (expq_data),
      .level     (expq_level)
  );

  // Readout control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_frame <= 1'b1;
      frame_slot <= 2'd3;
      read_slot <= 2'd0;
      read_active <= 1'b0;
      read_index <= {TV_PCM_INDEX_W{1'b0}};
      zero_half <= 1'b0;
      pcm_frame_exp0 <= 4'd0;
      pcm_frame_exp1 <= 4'd0;
    end else begin
      if (start_frame) begin
        first_frame <= 1'b0;
        frame_slot <= frame_slot + 1'b1;
        read_slot <= frame_slot;
        read_active <= 1'b1;
        read_index <= {TV_PCM_INDEX_W{1'b0}};
        zero_half <= first_frame;
        pcm_frame_exp0 <= expq_data[3:0];
        pcm_frame_exp1 <= expq_data[7:4];
      end else if (read_active) begin
        read_index <= read_index + 1'b1;
        if (read_done) begin
          read_active <= 1'b0;
        end
      end
    end
  end

  // Ring
  assign ring_en = read_active | valid_s3;
  assign ring_we = !read_active;
  assign ring_addr = read_active ? {read_slot + {1'b0, read_index[8]}, read_index[7:0]} :
      write_position;

  tv_ram_sp #(
      .WIDTH (TV_PCM_RING_W),
      .DEPTH (TV_PCM_RING_DEPTH),
      .ADDR_W(TV_PCM_RING_ADDR_W)
  ) u_ring (
      .clk  (clk),
      .en   (ring_en),
      .we   (ring_we),
      .addr (ring_addr),
      .wdata({sample1_s3, sample0_s3}),
      .rdata(ring_rdata)
  );

  // Hann coefficient
  assign hann_addr = read_index[8] ? (~read_index + 1'b1) : read_index;

  tv_hann_rom u_hann (
      .clk (clk),
      .addr(hann_addr),
      .data(hann_coef)
  );

  // Readout pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      first_r1 <= 1'b0;
      last_r1 <= 1'b0;
      zero_r1 <= 1'b0;
      valid_r2 <= 1'b0;
      first_r2 <= 1'b0;
      last_r2 <= 1'b0;
      valid_r3 <= 1'b0;
      first_r3 <= 1'b0;
      last_r3 <= 1'b0;
      valid_r4 <= 1'b0;
      first_r4 <= 1'b0;
      last_r4 <= 1'b0;
      pcm_frame_valid <= 1'b0;
      pcm_frame_first <= 1'b0;
      pcm_frame_last <= 1'b0;
    end else begin
      valid_r1 <= read_active;
      first_r1 <= read_active && read_index == {TV_PCM_INDEX_W{1'b0}};
      last_r1 <= read_done;
      zero_r1 <= zero_half && !read_index[8];
      valid_r2 <= valid_r1;
      first_r2 <= first_r1;
      last_r2 <= last_r1;
      valid_r3 <= valid_r2;
      first_r3 <= first_r2;
      last_r3 <= last_r2;
      valid_r4 <= valid_r3;
      first_r4 <= first_r3;
      last_r4 <= last_r3;
      pcm_frame_valid <= valid_r4;
      pcm_frame_first <= first_r4;
      pcm_frame_last <= last_r4;
    end
  end

  // Unwritten entries of the first frame read as zero
  always @(posedge clk) begin
    sample0_r2 <= zero_r1 ? 17'd0 : ring_rdata[16:0];
    sample1_r2 <= zero_r1 ? 17'd0 : ring_rdata[33:17];
    coef_r2 <= hann_coef;
  end

  tv_pcm_window u_window0 (
      .clk       (clk),
      .in_sample (sample0_r2),
      .exponent  (pcm_frame_exp0),
      .coef      (coef_r2),
      .out_sample(pcm_frame_re)
  );

  tv_pcm_window u_window1 (
      .clk       (clk),
      .in_sample (sample1_r2),
      .exponent  (pcm_frame_exp1),
      .coef      (coef_r2),
      .out_sample(pcm_frame_im)
  );

endmodule
