// Band accumulators of one channel.
// A term from the multipliers reads its band in the a1 stage and writes the sum
// back one cycle later. A term for the band written in the cycle before takes
// the last sum instead of the stale read. The band stage reads a band and
// clears it in the same cycle, and the clear wins over a write to that band.
module tv_mel_acc (
    clk,
    rst_n,
    band_m2,
    term_m2,
    valid_a1,
    bypass_a1,
    band_a1,
    rd_valid,
    rd_band,
    rd_data
);

  `include "tv_defs.vh"
  `include "tv_mel_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TV_BAND_W-1:0] band_m2;
  input wire [TV_MEL_TERM_W-1:0] term_m2;
  input wire valid_a1;
  input wire bypass_a1;
  input wire [TV_BAND_W-1:0] band_a1;
  input wire rd_valid;
  input wire [TV_BAND_W-1:0] rd_band;
  output wire [TV_MEL_ACC_W-1:0] rd_data;

  reg [TV_MEL_TERM_W-1:0] term_a1;
  reg [TV_MEL_ACC_W-1:0] current_a1;
  reg [TV_MEL_ACC_W-1:0] last_sum;
  reg [TV_MEL_ACC_W-1:0] acc[0:TV_FEAT_BANDS-1];

  wire [TV_MEL_ACC_W-1:0] sum = (bypass_a1 ? last_sum : current_a1) + {8'd0, term_a1};

  integer band;

  assign rd_data = acc[rd_band];

  // Accumulator read
  always @(posedge clk) begin
    term_a1 <= term_m2;
    current_a1 <= acc[band_m2];
  end

  // Accumulate, or clear for the band stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (band = 0; band < TV_FEAT_BANDS; band = band + 1) begin
        acc[band] <= {TV_MEL_ACC_W{1'b0}};
      end
      last_sum <= {TV_MEL_ACC_W{1'b0}};
    end else begin
      if (valid_a1) begin
        acc[band_a1] <= sum;
        last_sum <= sum;
      end
      if (rd_valid) begin
        acc[rd_band] <= {TV_MEL_ACC_W{1'b0}};
      end
    end
  end

endmodule
