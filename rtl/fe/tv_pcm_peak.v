// Hop peaks and block exponents of both channels
module tv_pcm_peak (
    clk,
    rst_n,
    in_valid,
    in_last,
    in_sample0,
    in_sample1,
    exp_valid,
    exp0,
    exp1
);

  `include "tv_defs.vh"
  `include "tv_pcm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_last;
  input wire [16:0] in_sample0;
  input wire [16:0] in_sample1;
  output reg exp_valid;
  output reg [3:0] exp0;
  output reg [3:0] exp1;

  reg                     valid_s1;
  reg                     last_s1;
  reg  [TV_PCM_MAG_W-1:0] magnitude0_s1;
  reg  [TV_PCM_MAG_W-1:0] magnitude1_s1;

  reg  [TV_PCM_MAG_W-1:0] hop_peak0;
  reg  [TV_PCM_MAG_W-1:0] hop_peak1;
  reg  [TV_PCM_MAG_W-1:0] previous_peak0;
  reg  [TV_PCM_MAG_W-1:0] previous_peak1;

  reg                     done_s2;
  reg  [TV_PCM_MAG_W-1:0] older0_s2;
  reg  [TV_PCM_MAG_W-1:0] older1_s2;
  reg  [TV_PCM_MAG_W-1:0] newer0_s2;
  reg  [TV_PCM_MAG_W-1:0] newer1_s2;

  reg                     done_s3;
  reg  [TV_PCM_MAG_W-1:0] window0_s3;
  reg  [TV_PCM_MAG_W-1:0] window1_s3;

  wire [TV_PCM_MAG_W-1:0] magnitude0 = in_sample0[16] ? (~in_sample0 + 1'b1) : in_sample0;
  wire [TV_PCM_MAG_W-1:0] magnitude1 = in_sample1[16] ? (~in_sample1 + 1'b1) : in_sample1;
  wire [TV_PCM_MAG_W-1:0] running0 = (magnitude0_s1 > hop_peak0) ? magnitude0_s1 : hop_peak0;
  wire [TV_PCM_MAG_W-1:0] running1 = (magnitude1_s1 > hop_peak1) ? magnitude1_s1 : hop_peak1;

  // Left shift that keeps the window peak below 2^16
  function automatic [3:0] block_exponent(input [TV_PCM_MAG_W-1:0] peak);
    integer bit_index;
    integer length;
    begin
      length = 0;
      for (bit_index = 0; bit_index < TV_PCM_MAG_W; bit_index = bit_index + 1) begin
        if (peak[bit_index]) begin
          length = bit_index + 1;
        end
      end
      if (length >= 16) begin
        block_exponent = 4'd0;
      end else if (length == 0) begin
        block_exponent = 4'd15;
      end else begin
        block_exponent = 4'd0 - length[3:0];
      end
    end
  endfunction

  // Magnitude
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      last_s1  <= in_valid & in_last;
    end
  end

  always @(posedge clk) begin
    magnitude0_s1 <= magnitude0;
    magnitude1_s1 <= magnitude1;
  end

  // Hop peaks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_peak0 <= {TV_PCM_MAG_W{1'b0}};
      hop_peak1 <= {TV_PCM_MAG_W{1'b0}};
      previous_peak0 <= {TV_PCM_MAG_W{1'b0}};
      previous_peak1 <= {TV_PCM_MAG_W{1'b0}};
      done_s2 <= 1'b0;
      older0_s2 <= {TV_PCM_MAG_W{1'b0}};
      older1_s2 <= {TV_PCM_MAG_W{1'b0}};
      newer0_s2 <= {TV_PCM_MAG_W{1'b0}};
      newer1_s2 <= {TV_PCM_MAG_W{1'b0}};
    end else begin
      done_s2 <= valid_s1 & last_s1;
      if (valid_s1 && last_s1) begin
        hop_peak0 <= {TV_PCM_MAG_W{1'b0}};
        hop_peak1 <= {TV_PCM_MAG_W{1'b0}};
        previous_peak0 <= running0;
        previous_peak1 <= running1;
        older0_s2 <= previous_peak0;
        older1_s2 <= previous_peak1;
        newer0_s2 <= running0;
        newer1_s2 <= running1;
      end else if (valid_s1) begin
        hop_peak0 <= running0;
        hop_peak1 <= running1;
      end
    end
  end

  // Window peaks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s3 <= 1'b0;
      window0_s3 <= {TV_PCM_MAG_W{1'b0}};
      window1_s3 <= {TV_PCM_MAG_W{1'b0}};
    end else begin
      done_s3 <= done_s2;
      window0_s3 <= (older0_s2 > newer0_s2) ? older0_s2 : newer0_s2;
      window1_s3 <= (older1_s2 > newer1_s2) ? older1_s2 : newer1_s2;
    end
  end

  // Exponents
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid <= 1'b0;
      exp0 <= 4'd0;
      exp1 <= 4'd0;
    end else begin
      exp_valid <= done_s3;
      exp0 <= block_exponent(window0_s3);
      exp1 <= block_exponent(window1_s3);
    end
  end

endmodule
