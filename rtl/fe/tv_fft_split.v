// Reorder memory and two-channel split. The pipeline writes Z in bit-reversed
// order into two 256-word banks split by bin bit 8, so bins k and 512 - k
// always sit in different banks and one read of each gives a whole output
// bin. Reads run ahead of tv_mel only as far as the output FIFO has room.
module tv_fft_split (
    clk,
    rst_n,
    write_en,
    write_position,
    write_re,
    write_im,
    start,
    start_exp0,
    start_exp1,
    reading,
    drained,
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
  input wire write_en;
  input wire [8:0] write_position;
  input wire [19:0] write_re;
  input wire [19:0] write_im;
  input wire start;
  input wire [3:0] start_exp0;
  input wire [3:0] start_exp1;
  output reg reading;
  output wire drained;
  output wire fft_bin_valid;
  input wire mel_bin_ready;
  output reg [TV_BIN_W-1:0] fft_bin_index;
  output wire fft_bin_last;
  output wire [TV_SPEC_W-1:0] fft_bin_re0;
  output wire [TV_SPEC_W-1:0] fft_bin_im0;
  output wire [TV_SPEC_W-1:0] fft_bin_re1;
  output wire [TV_SPEC_W-1:0] fft_bin_im1;
  output reg [TV_EXP_W-1:0] fft_bin_exp0;
  output reg [TV_EXP_W-1:0] fft_bin_exp1;

  localparam integer BANK_W = 2 * TV_FFT_Z_W;
  localparam integer ENTRY_W = 4 * TV_FFT_SPLIT_W;
  localparam integer LAST_BIN = TV_BINS - 1;

  // Bin k = rev9(p): bank is k[8] = p[0], address k[7:0] = reversed p[8:1]
  wire write_bank = write_position[0];
  reg [7:0] write_addr;
  integer i;

  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      write_addr[i] = write_position[8-i];
    end
  end

  // Read issue
  reg [TV_BIN_W-1:0] read_bin;
  reg read_first_s1;
  reg read_last_s1;
  reg valid_s1;
  reg valid_s2;
  wire [TV_FFT_OUT_ADDR_W:0] level;
  wire [TV_FFT_OUT_ADDR_W:0] in_flight = {{TV_FFT_OUT_ADDR_W{1'b0}}, valid_s1} +
      {{TV_FFT_OUT_ADDR_W{1'b0}}, valid_s2};
  wire issue = reading & ((level + in_flight) < TV_FFT_OUT_DEPTH[TV_FFT_OUT_ADDR_W:0]);
  wire [7:0] mirror_addr = 8'd0 - read_bin[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading  <= 1'b0;
      read_bin <= {TV_BIN_W{1'b0}};
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      if (start) begin
        reading  <= 1'b1;
        read_bin <= {TV_BIN_W{1'b0}};
      end else if (issue) begin
        reading  <= (read_bin != LAST_BIN[TV_BIN_W-1:0]);
        read_bin <= read_bin + 1'b1;
      end
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_first_s1 <= (read_bin == {TV_BIN_W{1'b0}});
      read_last_s1  <= (read_bin == LAST_BIN[TV_BIN_W-1:0]);
    end
  end

  // Banks
  wire [BANK_W-1:0] low_rdata;
  wire [BANK_W-1:0] high_rdata;

  tv_ram_sp #(
      .WIDTH (BANK_W),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_low (
      .clk  (clk),
      .en   ((write_en & ~write_bank) | issue),
      .we   (write_en & ~write_bank),
      .addr (write_en ? write_addr : read_bin[7:0]),
      .wdata({write_re, write_im}),
      .rdata(low_rdata)
  );

  tv_ram_sp #(
      .WIDTH (BANK_W),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_high (
      .clk  (clk),
      .en   ((write_en & write_bank) | issue),
      .we   (write_en & write_bank),
      .addr (write_en ? write_addr : mirror_addr),
      .wdata({write_re, write_im}),
      .rdata(high_rdata)
  );

  // Pick Z[k] and Z[512 - k]; bins 0 and 256 pair with themselves
  reg signed [TV_FFT_Z_W-1:0] a_re_s2;
  reg signed [TV_FFT_Z_W-1:0] a_im_s2;
  reg signed [TV_FFT_Z_W-1:0] b_re_s2;
  reg signed [TV_FFT_Z_W-1:0] b_im_s2;

  always @(posedge clk) begin
    if (valid_s1) begin
      {a_re_s2, a_im_s2} <= read_last_s1 ? high_rdata : low_rdata;
      {b_re_s2, b_im_s2} <= read_first_s1 ? low_rdata : high_rdata;
    end
  end

  // Split sums, exact
  wire signed [TV_FFT_SPLIT_W-1:0] re0 = a_re_s2 + b_re_s2;
  wire signed [TV_FFT_SPLIT_W-1:0] im0 = a_im_s2 - b_im_s2;
  wire signed [TV_FFT_SPLIT_W-1:0] re1 = a_im_s2 + b_im_s2;
  wire signed [TV_FFT_SPLIT_W-1:0] im1 = b_re_s2 - a_re_s2;

  // Output FIFO
  wire [ENTRY_W-1:0] out_entry;
  wire out_fire = fft_bin_valid & mel_bin_ready;
  // Reads are issued only with room in the FIFO, so push_ready is for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  tv_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (TV_FFT_OUT_DEPTH),
      .ADDR_W(TV_FFT_OUT_ADDR_W)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s2),
      .push_ready(out_push_ready),
      .push_data ({re0, im0, re1, im1}),
      .pop_valid (fft_bin_valid),
      .pop_ready (mel_bin_ready),
      .pop_data  (out_entry),
      .level     (level)
  );

  assign drained = (level == {(TV_FFT_OUT_ADDR_W + 1) {1'b0}}) & ~valid_s1 & ~valid_s2;
  assign fft_bin_last = (fft_bin_index == LAST_BIN[TV_BIN_W-1:0]);

  localparam integer PAD = TV_SPEC_W - TV_FFT_SPLIT_W;
  wire [TV_FFT_SPLIT_W-1:0] out_re0 = out_entry[4*TV_FFT_SPLIT_W-1:3*TV_FFT_SPLIT_W];
  wire [TV_FFT_SPLIT_W-1:0] out_im0 = out_entry[3*TV_FFT_SPLIT_W-1:2*TV_FFT_SPLIT_W];
  wire [TV_FFT_SPLIT_W-1:0] out_re1 = out_entry[2*TV_FFT_SPLIT_W-1:TV_FFT_SPLIT_W];
  wire [TV_FFT_SPLIT_W-1:0] out_im1 = out_entry[TV_FFT_SPLIT_W-1:0];

  assign fft_bin_re0 = {{PAD{out_re0[TV_FFT_SPLIT_W-1]}}, out_re0};
  assign fft_bin_im0 = {{PAD{out_im0[TV_FFT_SPLIT_W-1]}}, out_im0};
  assign fft_bin_re1 = {{PAD{out_re1[TV_FFT_SPLIT_W-1]}}, out_re1};
  assign fft_bin_im1 = {{PAD{out_im1[TV_FFT_SPLIT_W-1]}}, out_im1};

  // Output bin number and the frame's exponents
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_bin_index <= {TV_BIN_W{1'b0}};
      fft_bin_exp0  <= {TV_EXP_W{1'b0}};
      fft_bin_exp1  <= {TV_EXP_W{1'b0}};
    end else begin
      if (out_fire) begin
        fft_bin_index <= fft_bin_last ? {TV_BIN_W{1'b0}} : fft_bin_index + 1'b1;
      end
      if (start) begin
        fft_bin_exp0 <= start_exp0;
        fft_bin_exp1 <= start_exp1;
      end
    end
  end

endmodule
