// Feature write monitor, bound into tv_mel

module fe_feat_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        mel_feat_wr_valid,
    input logic        mel_feat_wr_chan,
    input logic [ 5:0] mel_feat_wr_band,
    input logic [31:0] mel_feat_wr_hop,
    input logic [ 7:0] mel_feat_wr_value
);

  import "DPI-C" function void fe_dpi_feature(
    input int chan,
    input int band,
    input int unsigned hop,
    input int value
  );

  always @(posedge clk) begin
    if (rst_n && mel_feat_wr_valid)
      fe_dpi_feature(int'(mel_feat_wr_chan), int'(mel_feat_wr_band), mel_feat_wr_hop,
                     int'($signed(mel_feat_wr_value)));
  end

endmodule
