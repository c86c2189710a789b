// Feature rings of both channels, written a byte at a time by read-modify-write
// and read as rotated rows for the feature copy
module tv_mel_ring (
    clk,
    rst_n,
    hop,
    in_valid,
    in_chan,
    in_band,
    in_value,
    feat_wr_valid,
    feat_wr_chan,
    feat_wr_band,
    feat_wr_hop,
    feat_wr_value,
    rd_valid,
    rd_ready,
    rd_chan,
    rd_band,
    rvalid,
    rdata
);

  `include "tv_defs.vh"
  `include "tv_mel_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [31:0] hop;
  input wire in_valid;
  input wire in_chan;
  input wire [5:0] in_band;
  input wire [7:0] in_value;
  output reg feat_wr_valid;
  output reg feat_wr_chan;
  output reg [5:0] feat_wr_band;
  output wire [31:0] feat_wr_hop;
  output reg [7:0] feat_wr_value;
  input wire rd_valid;
  input wire rd_ready;
  input wire rd_chan;
  input wire [5:0] rd_band;
  output reg rvalid;
  output reg [511:0] rdata;

  wire                    rd_accept = rd_valid & rd_ready;
  wire [TV_MEL_POS_W-1:0] position = hop[TV_MEL_POS_W-1:0];
  wire                    hop_short = (hop < TV_FEAT_FRAMES);

  wire [   TV_WORD_W-1:0] ring_rdata                                                       [0:1];
  wire [   TV_WORD_W-1:0] merged;
  wire [             1:0] ring_en;
  wire [             1:0] ring_we;
  wire [   TV_BAND_W-1:0] ring_addr                                                        [0:1];

  reg                     valid_c1;
  reg                     chan_c1;
  reg                     valid_c2;
  reg                     valid_c3;
  reg                     valid_c4;
  reg  [   TV_WORD_W-1:0] row_c2;
  reg  [   TV_WORD_W-1:0] row_c3;
  reg  [   TV_WORD_W-1:0] row_c4;

  // Rotations by the hop count
  wire [ 2*TV_WORD_W-1:0] doubled_c2 = {row_c2, row_c2};
  wire [ 2*TV_WORD_W-1:0] doubled_c3 = {row_c3, row_c3};
  wire [   TV_WORD_W-1:0] fine = doubled_c2[{4'b0000, position[2:0], 3'b000}+:TV_WORD_W];
  wire [   TV_WORD_W-1:0] coarse = doubled_c3[{1'b0, position[5:3], 6'b000000}+:TV_WORD_W];

  genvar lane;
  genvar chan;

  assign feat_wr_hop = hop + 1'b1;

  // Byte merge
  generate
    for (lane = 0; lane < TV_WORD_BYTES; lane = lane + 1) begin : g_merge
      assign merged[8*lane+:8] = (position == lane) ? feat_wr_value :
          ring_rdata[feat_wr_chan][8*lane+:8];
    end
  endgenerate

  // Ring RAMs
  generate
    for (chan = 0; chan < 2; chan = chan + 1) begin : g_ring
      assign ring_we[chan] = feat_wr_valid && (feat_wr_chan == chan);
      assign ring_en[chan] = ring_we[chan] || (in_valid && (in_chan == chan)) ||
          (rd_accept && (rd_chan == chan));
      assign ring_addr[chan] = ring_we[chan] ? feat_wr_band :
          (in_valid && in_chan == chan) ? in_band : rd_band;

      tv_ram_sp #(
          .WIDTH (TV_WORD_W),
          .DEPTH (TV_FEAT_BANDS),
          .ADDR_W(TV_BAND_W)
      ) u_ring (
          .clk  (clk),
          .en   (ring_en[chan]),
          .we   (ring_we[chan]),
          .addr (ring_addr[chan]),
          .wdata(merged),
          .rdata(ring_rdata[chan])
      );
    end
  endgenerate

  // Write phase of the read-modify-write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feat_wr_valid <= 1'b0;
      feat_wr_chan  <= 1'b0;
      feat_wr_band  <= {TV_BAND_W{1'b0}};
      feat_wr_value <= 8'd0;
    end else begin
      feat_wr_valid <= in_valid;
      if (in_valid) begin
        feat_wr_chan  <= in_chan;
        feat_wr_band  <= in_band;
        feat_wr_value <= in_value;
      end
    end
  end

  // Copy read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
      chan_c1  <= 1'b0;
      valid_c2 <= 1'b0;
      valid_c3 <= 1'b0;
      valid_c4 <= 1'b0;
      rvalid   <= 1'b0;
    end else begin
      valid_c1 <= rd_accept;
      if (rd_accept) begin
        chan_c1 <= rd_chan;
      end
      valid_c2 <= valid_c1;
      valid_c3 <= valid_c2;
      valid_c4 <= valid_c3;
      rvalid   <= valid_c4;
    end
  end

  always @(posedge clk) begin
    row_c2 <= ring_rdata[chan_c1];
    row_c3 <= fine;
    row_c4 <= coarse;
  end

  // Frames older than the first one after reset read as zero
  generate
    for (lane = 0; lane < TV_WORD_BYTES; lane = lane + 1) begin : g_mask
      localparam [TV_MEL_POS_W:0] Byte = lane;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rdata[8*lane+:8] <= 8'd0;
        end else if (valid_c4) begin
          rdata[8*lane+:8] <= (hop_short && (Byte + {1'b0, position} < 7'd64)) ?
              8'd0 : row_c4[8*lane+:8];
        end
      end
    end
  endgenerate

endmodule
