// tv_wdec behind a tv_loop that opens a layer with its first request after reset
module tv_wdec_m45_env (
    clk,
    rst_n,
    loop_pass_valid,
    wdec_pass_ready,
    loop_pass_kind,
    loop_pass_w_offset,
    loop_pass_w_bytes,
    loop_pass_taps,
    loop_pass_in_ch,
    loop_pass_out_ch,
    loop_pass_dead,
    loop_pass_first,
    loop_pass_w8,
    loop_pass_h_ch,
    loop_pass_dead_h,
    wdec_slot_req,
    wdec_slot_addr,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata,
    wdec_term_valid,
    loop_term_ready,
    wdec_term_eop,
    wdec_term_err,
    wdec_term_neg,
    wdec_term_shift,
    wdec_term_first,
    wdec_term_last,
    wdec_term_oc,
    wdec_term_ic,
    wdec_term_tap,
    wdec_term_empty,
    wdec_term_dense,
    wdec_term_lane_nz,
    wdec_term_lane_neg,
    wdec_term_lane_shift,
    wdec_term_h,
    wdec_drop_valid,
    wdec_drop_count,
    wdec_check_valid,
    wdec_check_err
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_pass_valid;
  output wire wdec_pass_ready;
  input wire [TV_KIND_W-1:0] loop_pass_kind;
  input wire [TV_BYTES_W-1:0] loop_pass_w_offset;
  input wire [TV_BYTES_W-1:0] loop_pass_w_bytes;
  input wire [TV_TAPS_W-1:0] loop_pass_taps;
  input wire [TV_CH_W-1:0] loop_pass_in_ch;
  input wire [TV_CH_W-1:0] loop_pass_out_ch;
  input wire [TV_CH_MAX-1:0] loop_pass_dead;
  input wire loop_pass_first;
  input wire loop_pass_w8;
  input wire [TV_GRU_H_W-1:0] loop_pass_h_ch;
  input wire [TV_GRU_H_MAX-1:0] loop_pass_dead_h;
  output wire wdec_slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] wdec_slot_addr;
  input wire dma_slot_gnt;
  input wire dma_slot_rvalid;
  input wire [TV_SLOT_WORD_W-1:0] dma_slot_rdata;
  output wire wdec_term_valid;
  input wire loop_term_ready;
  output wire wdec_term_eop;
  output wire wdec_term_err;
  output wire wdec_term_neg;
  output wire [TV_DIGIT_SHIFT_W-1:0] wdec_term_shift;
  output wire wdec_term_first;
  output wire wdec_term_last;
  output wire [TV_CH_IDX_W-1:0] wdec_term_oc;
  output wire [TV_CH_IDX_W-1:0] wdec_term_ic;
  output wire [TV_TAPS_W-1:0] wdec_term_tap;
  output wire [TV_EMPTY_W-1:0] wdec_term_empty;
  output wire wdec_term_dense;
  output wire [TV_LANES-1:0] wdec_term_lane_nz;
  output wire [TV_LANES-1:0] wdec_term_lane_neg;
  output wire [TV_LANES*TV_LANE_SHIFT_W-1:0] wdec_term_lane_shift;
  output wire wdec_term_h;
  output wire wdec_drop_valid;
  output wire [TV_DROP_COUNT_W-1:0] wdec_drop_count;
  output wire wdec_check_valid;
  output wire wdec_check_err;

  // tv_loop sets loop_pass_first on the first request of every layer, and
  // an FC layer has a single pass. So a request after reset or after an FC
  // or INT8 request always opens a layer. We force the flag there and leave every
  // other request free.
  reg  layer_open;
  wire pass_first = loop_pass_first || !layer_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_open <= 1'b0;
    end else if (loop_pass_valid && wdec_pass_ready) begin
      layer_open <= loop_pass_kind != TV_KIND_FC && !loop_pass_w8;
    end
  end

  tv_wdec u_tv_wdec (
      .clk(clk),
      .rst_n(rst_n),
      .loop_pass_valid(loop_pass_valid),
      .wdec_pass_ready(wdec_pass_ready),
      .loop_pass_kind(loop_pass_kind),
      .loop_pass_w_offset(loop_pass_w_offset),
      .loop_pass_w_bytes(loop_pass_w_bytes),
      .loop_pass_taps(loop_pass_taps),
      .loop_pass_in_ch(loop_pass_in_ch),
      .loop_pass_out_ch(loop_pass_out_ch),
      .loop_pass_dead(loop_pass_dead),
      .loop_pass_first(pass_first),
      .loop_pass_w8(loop_pass_w8),
      .loop_pass_h_ch(loop_pass_h_ch),
      .loop_pass_dead_h(loop_pass_dead_h),
      .loop_pass_late(1'b0),
      .loop_mask_valid(1'b0),
      .loop_mask_final(1'b0),
      .loop_mask_dead({TV_CH_MAX{1'b0}}),
      .wdec_slot_req(wdec_slot_req),
      .wdec_slot_addr(wdec_slot_addr),
      .dma_slot_gnt(dma_slot_gnt),
      .dma_slot_rvalid(dma_slot_rvalid),
      .dma_slot_rdata(dma_slot_rdata),
      .wdec_term_valid(wdec_term_valid),
      .loop_term_ready(loop_term_ready),
      .wdec_term_eop(wdec_term_eop),
      .wdec_term_err(wdec_term_err),
      .wdec_term_neg(wdec_term_neg),
      .wdec_term_shift(wdec_term_shift),
      .wdec_term_first(wdec_term_first),
      .wdec_term_last(wdec_term_last),
      .wdec_term_oc(wdec_term_oc),
      .wdec_term_ic(wdec_term_ic),
      .wdec_term_tap(wdec_term_tap),
      .wdec_term_empty(wdec_term_empty),
      .wdec_term_dense(wdec_term_dense),
      .wdec_term_lane_nz(wdec_term_lane_nz),
      .wdec_term_lane_neg(wdec_term_lane_neg),
      .wdec_term_lane_shift(wdec_term_lane_shift),
      .wdec_term_h(wdec_term_h),
      .wdec_drop_valid(wdec_drop_valid),
      .wdec_drop_count(wdec_drop_count),
      .wdec_check_valid(wdec_check_valid),
      .wdec_check_err(wdec_check_err)
  );

endmodule
