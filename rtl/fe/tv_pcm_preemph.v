// Pre-emphasis of one channel, three pipeline stages from pop to result
module tv_pcm_preemph (
    clk,
    rst_n,
    in_valid,
    in_sample,
    enable,
    coef,
    out_sample
);

  `include "tv_defs.vh"
  `include "tv_pcm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [15:0] in_sample;
  input wire enable;
  input wire [15:0] coef;
  output reg [16:0] out_sample;

  reg signed [15:0] previous;
  reg signed [15:0] sample_s1;
  reg signed [TV_PCM_PROD_W-1:0] product_s1;
  reg enable_s1;
  reg signed [15:0] sample_s2;
  reg signed [17:0] round_s2;
  reg enable_s2;

  wire signed [TV_PCM_PROD_W-1:0] product = $signed({1'b0, coef}) * previous;
  // Low bits fall away in the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TV_PCM_PROD_W-1:0] rounded = product_s1 + 33'sd16384;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [18:0] difference = {{3{sample_s2[15]}}, sample_s2} - {round_s2[17], round_s2};

  // Previous sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous <= 16'sd0;
    end else if (in_valid) begin
      previous <= $signed(in_sample);
    end
  end

  // Product with the previous sample
  always @(posedge clk) begin
    if (in_valid) begin
      sample_s1  <= $signed(in_sample);
      product_s1 <= product;
      enable_s1  <= enable;
    end
  end

  // Rounding shift
  always @(posedge clk) begin
    sample_s2 <= sample_s1;
    round_s2  <= rounded[TV_PCM_PROD_W-1:15];
    enable_s2 <= enable_s1;
  end

  // Difference and saturation
  always @(posedge clk) begin
    if (!enable_s2) begin
      out_sample <= {sample_s2[15], sample_s2};
    end else if (difference > 19'sd65535) begin
      out_sample <= 17'h0ffff;
    end else if (difference < -19'sd65536) begin
      out_sample <= 17'h10000;
    end else begin
      out_sample <= difference[16:0];
    end
  end

endmodule
