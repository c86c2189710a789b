// Mel bands, log features and feature rings.
// Bin powers from tv_fft are walked against the sparse filter table into 40
// band accumulators per channel. Once the rings are free (no frame waiting for
// its acknowledge and no copy hold), the 80 band values pass the log and
// normalization pipeline one per cycle and are written into the rings, and
// then the frame is announced to tv_sched with its hop number.
module tv_mel (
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
    reg_run,
    reg_mel_floor,
    reg_mel_ctrl,
    reg_mel_scale,
    reg_mtab_wr,
    reg_mtab_rd,
    reg_mtab_addr,
    reg_mtab_wdata,
    mel_mtab_rdata,
    mel_mtab_rvalid,
    mel_frame_valid,
    mel_frame_hop,
    mel_hop,
    sched_frame_ack,
    sched_copy_hold,
    sched_ring_rd_valid,
    sched_ring_rd_chan,
    sched_ring_rd_band,
    mel_ring_rd_ready,
    mel_ring_rvalid,
    mel_ring_rdata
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
  input wire reg_run;
  input wire [31:0] reg_mel_floor;
  input wire [31:0] reg_mel_ctrl;
  input wire [31:0] reg_mel_scale;
  input wire reg_mtab_wr;
  input wire reg_mtab_rd;
  input wire [TV_MEL_TAB_ADDR_W-1:0] reg_mtab_addr;
  input wire [31:0] reg_mtab_wdata;
  output wire [31:0] mel_mtab_rdata;
  output wire mel_mtab_rvalid;
  output reg mel_frame_valid;
  output reg [TV_HOP_W-1:0] mel_frame_hop;
  output reg [TV_HOP_W-1:0] mel_hop;
  input wire sched_frame_ack;
  input wire sched_copy_hold;
  input wire sched_ring_rd_valid;
  input wire sched_ring_rd_chan;
  input wire [TV_BAND_W-1:0] sched_ring_rd_band;
  output reg mel_ring_rd_ready;
  output wire mel_ring_rvalid;
  output wire [TV_WORD_W-1:0] mel_ring_rdata;

  // Bin queue
  wire bin_valid;
  wire bin_pop;
  wire [TV_BIN_W-1:0] bin_index;
  wire bin_last;
  wire [TV_EXP_W-1:0] bin_exp0;
  wire [TV_EXP_W-1:0] bin_exp1;
  wire [TV_MEL_POWER_W-1:0] bin_power0;
  wire [TV_MEL_POWER_W-1:0] bin_power1;

  // Accumulated frame
  wire acc_full;
  wire [TV_EXP_W-1:0] frame_exp0;
  wire [TV_EXP_W-1:0] frame_exp1;
  wire [TV_MEL_ACC_W-1:0] acc_rd_data;

  // Band items
  reg write_busy;
  reg issuing;
  reg [TV_MEL_ITEM_W-1:0] item;
  reg item_valid_q;
  reg item_chan_q;
  reg [TV_BAND_W-1:0] item_band_q;
  reg [TV_EXP_W-1:0] item_exp_q;
  reg mean_ready;
  wire band_valid;
  wire band_chan;
  wire [TV_BAND_W-1:0] band_band;
  wire [7:0] band_value;

  // Feature observation, watched by the bound feature monitor
  wire mel_feat_wr_valid;
  wire mel_feat_wr_chan;
  wire [TV_BAND_W-1:0] mel_feat_wr_band;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_HOP_W-1:0] mel_feat_wr_hop;
  wire [TV_ACT_W-1:0] mel_feat_wr_value;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register fields
  wire [TV_MEL_LEN_W-1:0] table_length_field = reg_mel_ctrl[TV_MEL_CTRL_LEN_LSB+:TV_MEL_LEN_W];
  wire [3:0] norm_shift = reg_mel_ctrl[TV_MEL_CTRL_SHIFT_LSB+:4];
  wire norm_enable = reg_mel_ctrl[TV_MEL_CTRL_NORM_EN];
  wire [7:0] log_offset = reg_mel_ctrl[TV_MEL_CTRL_OFFSET_LSB+:8];
  wire [15:0] scale = reg_mel_scale[TV_MEL_SCALE_LSB+:16];
  wire [4:0] scale_shift = reg_mel_scale[TV_MEL_SCALE_SHIFT_LSB+:5];
  // Reserved register bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_unused = reg_mel_ctrl;
  wire [31:0] scale_unused = reg_mel_scale;
  /* verilator lint_on UNUSEDSIGNAL */

  wire rings_free = !mel_frame_valid && !sched_copy_hold;
  wire write_start = acc_full && rings_free && !write_busy;
  wire last_item = issuing && (item == TV_MEL_ITEMS[TV_MEL_ITEM_W-1:0] - 1'b1);
  wire frame_written = mel_feat_wr_valid && mel_feat_wr_chan &&
      (mel_feat_wr_band == TV_MEL_LAST_BAND);

  tv_mel_power u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_bin_valid(fft_bin_valid),
      .mel_bin_ready(mel_bin_ready),
      .fft_bin_index(fft_bin_index),
      .fft_bin_last (fft_bin_last),
      .fft_bin_re0  (fft_bin_re0),
      .fft_bin_im0  (fft_bin_im0),
      .fft_bin_re1  (fft_bin_re1),
      .fft_bin_im1  (fft_bin_im1),
      .fft_bin_exp0 (fft_bin_exp0),
      .fft_bin_exp1 (fft_bin_exp1),
      .bin_valid    (bin_valid),
      .bin_pop      (bin_pop),
      .bin_index    (bin_index),
      .bin_last     (bin_last),
      .bin_exp0     (bin_exp0),
      .bin_exp1     (bin_exp1),
      .bin_power0   (bin_power0),
      .bin_power1   (bin_power1)
  );

  tv_mel_walk u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_run           (reg_run),
      .table_length_field(table_length_field),
      .reg_mtab_wr       (reg_mtab_wr),
      .reg_mtab_rd       (reg_mtab_rd),
      .reg_mtab_addr     (reg_mtab_addr),
      .reg_mtab_wdata    (reg_mtab_wdata),
      .mel_mtab_rdata    (mel_mtab_rdata),
      .mel_mtab_rvalid   (mel_mtab_rvalid),
      .bin_valid         (bin_valid),
      .bin_pop           (bin_pop),
      .bin_index         (bin_index),
      .bin_last          (bin_last),
      .bin_exp0          (bin_exp0),
      .bin_exp1          (bin_exp1),
      .bin_power0        (bin_power0),
      .bin_power1        (bin_power1),
      .acc_full          (acc_full),
      .frame_exp0        (frame_exp0),
      .frame_exp1        (frame_exp1),
      .acc_release       (last_item),
      .acc_rd_valid      (issuing),
      .acc_rd_chan       (item[0]),
      .acc_rd_band       (item[TV_MEL_ITEM_W-1:1]),
      .acc_rd_data       (acc_rd_data)
  );

  // Band items in the order band 0 channel 0, band 0 channel 1, band 1 ...
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy <= 1'b0;
      issuing <= 1'b0;
      item <= {TV_MEL_ITEM_W{1'b0}};
      item_valid_q <= 1'b0;
      item_chan_q <= 1'b0;
      item_band_q <= {TV_BAND_W{1'b0}};
      item_exp_q <= {TV_EXP_W{1'b0}};
      mel_ring_rd_ready <= 1'b0;
    end else begin
      if (write_start) begin
        write_busy <= 1'b1;
        issuing <= 1'b1;
        item <= {TV_MEL_ITEM_W{1'b0}};
      end else begin
        if (issuing) begin
          item <= item + 1'b1;
        end
        if (last_item) begin
          issuing <= 1'b0;
        end
        if (frame_written) begin
          write_busy <= 1'b0;
        end
      end
      item_valid_q <= issuing;
      item_chan_q <= item[0];
      item_band_q <= item[TV_MEL_ITEM_W-1:1];
      item_exp_q <= item[0] ? frame_exp1 : frame_exp0;
      mel_ring_rd_ready <= !write_start && !write_busy;
    end
  end

  tv_mel_band u_band (
      .clk        (clk),
      .rst_n      (rst_n),
      .floor_value(reg_mel_floor),
      .norm_shift (norm_shift),
      .norm_enable(norm_enable),
      .log_offset (log_offset),
      .scale      (scale),
      .scale_shift(scale_shift),
      .mean_ready (mean_ready),
      .in_valid   (item_valid_q),
      .in_chan    (item_chan_q),
      .in_band    (item_band_q),
      .in_exp     (item_exp_q),
      .in_acc     (acc_rd_data),
      .out_valid  (band_valid),
      .out_chan   (band_chan),
      .out_band   (band_band),
      .out_value  (band_value)
  );

  tv_mel_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .hop          (mel_hop),
      .in_valid     (band_valid),
      .in_chan      (band_chan),
      .in_band      (band_band),
      .in_value     (band_value),
      .feat_wr_valid(mel_feat_wr_valid),
      .feat_wr_chan (mel_feat_wr_chan),
      .feat_wr_band (mel_feat_wr_band),
      .feat_wr_hop  (mel_feat_wr_hop),
      .feat_wr_value(mel_feat_wr_value),
      .rd_valid     (sched_ring_rd_valid),
      .rd_ready     (mel_ring_rd_ready),
      .rd_chan      (sched_ring_rd_chan),
      .rd_band      (sched_ring_rd_band),
      .rvalid       (mel_ring_rvalid),
      .rdata        (mel_ring_rdata)
  );

  // Frame handshake and hop counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mel_frame_valid <= 1'b0;
      mel_frame_hop <= {TV_HOP_W{1'b0}};
      mel_hop <= {TV_HOP_W{1'b0}};
      mean_ready <= 1'b0;
    end else begin
      if (frame_written) begin
        mel_frame_valid <= 1'b1;
        mel_frame_hop <= mel_hop + 1'b1;
        mel_hop <= mel_hop + 1'b1;
        mean_ready <= 1'b1;
      end else if (sched_frame_ack) begin
        mel_frame_valid <= 1'b0;
      end
    end
  end

endmodule
