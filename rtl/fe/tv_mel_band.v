// Band value to INT8 feature: floor, log2, exponent, running mean and scaling.
// One band of one channel enters per cycle and leaves eleven cycles later.
// The running means sit in a small one-read-one-write RAM, read three stages
// before they are written back, so every band of a frame can follow its
// neighbour without a stall.
module tv_mel_band (
    clk,
    rst_n,
    floor_value,
    norm_shift,
    norm_enable,
    log_offset,
    scale,
    scale_shift,
    mean_ready,
    in_valid,
    in_chan,
    in_band,
    in_exp,
    in_acc,
    out_valid,
    out_chan,
    out_band,
    out_value
);

  `include "tv_defs.vh"
  `include "tv_mel_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [31:0] floor_value;
  input wire [3:0] norm_shift;
  input wire norm_enable;
  input wire [7:0] log_offset;
  input wire [15:0] scale;
  input wire [4:0] scale_shift;
  input wire mean_ready;
  input wire in_valid;
  input wire in_chan;
  input wire [5:0] in_band;
  input wire [3:0] in_exp;
  input wire [56:0] in_acc;
  output reg out_valid;
  output reg out_chan;
  output reg [5:0] out_band;
  output reg [7:0] out_value;

  localparam integer Stages = 10;
  localparam integer TagW = 1 + TV_BAND_W + TV_EXP_W;

  // Stage tags
  reg [Stages:1] valid;
  reg [TagW-1:0] tag[1:Stages];

  reg [TV_MEL_ACC_W-1:0] acc_s1;
  reg [TV_MEL_VALUE_W-1:0] floor_s1;
  reg [TV_MEL_VALUE_W-1:0] value_s2;
  reg [TV_MEL_VALUE_W-1:0] value_s3;
  reg [TV_MEL_POS_W-1:0] position_s3;
  reg [TV_MEL_POS_W-1:0] position_s4;
  wire [TV_MEL_LOG_FRAC_W-1:0] log_fraction;
  reg [TV_MEL_F_W-1:0] log_s5;
  reg [TV_MEL_MEAN_W-1:0] mean_s5;
  reg [TV_MEL_MEAN_W-1:0] level_s6;
  reg [TV_MEL_MEAN_W-1:0] mean_s6;
  reg [TV_MEL_MEAN_W-1:0] delta_s6;
  reg [TV_MEL_G_W-1:0] g_s7;
  reg [36:0] high_s8;
  reg [36:0] low_s8;
  reg [TV_MEL_SCALED_W-1:0] scaled_s9;
  reg [TV_MEL_SCALED_W-1:0] rounded_s10;

  wire [TV_MEL_MEAN_W-1:0] mean_rdata;
  wire mean_write = valid[6];
  wire [TV_MEL_ITEM_W-1:0] mean_write_addr = {tag[6][TagW-2:TV_EXP_W], tag[6][TagW-1]};
  wire [TV_MEL_ITEM_W-1:0] mean_read_addr = {tag[3][TagW-2:TV_EXP_W], tag[3][TagW-1]};

  integer stage;

  // Leading one of a nonzero value
  function automatic [TV_MEL_POS_W-1:0] leading_one(input [TV_MEL_VALUE_W-1:0] value);
    integer bit_index;
    begin
      leading_one = {TV_MEL_POS_W{1'b0}};
      for (bit_index = 0; bit_index < TV_MEL_VALUE_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[TV_MEL_POS_W-1:0];
        end
      end
    end
  endfunction

  wire [TV_MEL_VALUE_W-1:0] value_nonzero = (value_s2 == {TV_MEL_VALUE_W{1'b0}}) ?
      {{(TV_MEL_VALUE_W - 1) {1'b0}}, 1'b1} : value_s2;
  // Only the eight bits below the leading one are kept for the table index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_MEL_VALUE_W-1:0] normalized = value_s3 << (6'd62 - position_s3);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TV_MEL_LOG_INDEX_W-1:0] log_index = normalized[61:54];
  wire [TV_EXP_W-1:0] exp_s4 = tag[4][TV_EXP_W-1:0];
  wire [TV_MEL_F_W-1:0] log_value = {2'b00, position_s4, log_fraction} - {3'b000, exp_s4, 11'd0};
  wire [TV_MEL_MEAN_W-1:0] level = {{1{log_s5[TV_MEL_F_W-1]}}, log_s5, 8'd0};
  wire [TV_MEL_MEAN_W-1:0] mean_start = mean_ready ? mean_s5 : level;
  wire signed [TV_MEL_MEAN_W-1:0] mean_step = $signed(delta_s6) >>> norm_shift;
  wire [TV_MEL_G_W-1:0] offset_level = {level_s6[TV_MEL_MEAN_W-1], level_s6} -
      {2'b00, log_offset, 18'd0};
  wire [TV_MEL_SCALED_W-1:0] round_bias = (scale_shift == 5'd0) ? {TV_MEL_SCALED_W{1'b0}} :
      ({{(TV_MEL_SCALED_W - 1) {1'b0}}, 1'b1} << (scale_shift - 1'b1));
  wire signed [TV_MEL_SCALED_W-1:0] biased = scaled_s9 + round_bias;
  wire signed [TV_MEL_SCALED_W-1:0] shifted = biased >>> scale_shift;

  // Stage valids and tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= {Stages{1'b0}};
    end else begin
      valid <= {valid[Stages-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    tag[1] <= {in_chan, in_band, in_exp};
    for (stage = 2; stage <= Stages; stage = stage + 1) begin
      tag[stage] <= tag[stage-1];
    end
  end

  // Floor at the frame's scale
  always @(posedge clk) begin
    acc_s1   <= in_acc;
    floor_s1 <= {31'd0, floor_value} << {in_exp, 1'b0};
  end

  always @(posedge clk) begin
    value_s2 <= {6'd0, acc_s1} + floor_s1;
  end

  // Leading one
  always @(posedge clk) begin
    value_s3 <= value_nonzero;
    position_s3 <= leading_one(value_nonzero);
  end

  // Log table lookup
  tv_log2_rom u_log2 (
      .clk (clk),
      .addr(log_index),
      .data(log_fraction)
  );

  always @(posedge clk) begin
    position_s4 <= position_s3;
  end

  // Log2 less twice the exponent
  always @(posedge clk) begin
    log_s5  <= log_value;
    mean_s5 <= mean_rdata;
  end

  // Difference to the running mean
  always @(posedge clk) begin
    level_s6 <= level;
    mean_s6  <= mean_start;
    delta_s6 <= level - mean_start;
  end

  // Mean update and the value to scale
  always @(posedge clk) begin
    g_s7 <= norm_enable ? {delta_s6[TV_MEL_MEAN_W-1], delta_s6} : offset_level;
  end

  tv_ram_1r1w #(
      .WIDTH (TV_MEL_MEAN_W),
      .DEPTH (TV_MEL_ITEMS),
      .ADDR_W(TV_MEL_ITEM_W)
  ) u_mean (
      .clk    (clk),
      .rd_en  (valid[3]),
      .rd_addr(mean_read_addr),
      .rd_data(mean_rdata),
      .wr_en  (mean_write),
      .wr_addr(mean_write_addr),
      .wr_data(mean_s6 + mean_step)
  );

  // Scale
  always @(posedge clk) begin
    high_s8 <= $signed(g_s7) * $signed({1'b0, scale[15:8]});
    low_s8  <= $signed(g_s7) * $signed({1'b0, scale[7:0]});
  end

  always @(posedge clk) begin
    scaled_s9 <= {high_s8, 8'd0} + {{8{low_s8[36]}}, low_s8};
  end

  always @(posedge clk) begin
    rounded_s10 <= shifted;
  end

  // Saturate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_chan  <= 1'b0;
      out_band  <= {TV_BAND_W{1'b0}};
      out_value <= 8'd0;
    end else begin
      out_valid <= valid[10];
      out_chan  <= tag[10][TagW-1];
      out_band  <= tag[10][TagW-2:TV_EXP_W];
      if ($signed(rounded_s10) > 45'sd127) begin
        out_value <= 8'h7f;
      end else if ($signed(rounded_s10) < -45'sd128) begin
        out_value <= 8'h80;
      end else begin
        out_value <= rounded_s10[7:0];
      end
    end
  end

endmodule
