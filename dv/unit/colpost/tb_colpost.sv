// Column and drain wired as in tv_top, driven from tb_colpost.cpp
module tb_colpost (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         act_out_valid,
    input  logic [511:0] act_out_data,
    input  logic [289:0] act_out_tag,
    output logic         col_stall,
    output logic         col_retire,
    input  logic         sched_lcfg_valid,
    output logic         post_lcfg_ready,
    input  logic [  3:0] sched_lcfg_kind,
    input  logic [  1:0] sched_lcfg_clamp,
    input  logic [  7:0] sched_lcfg_relu6_max,
    input  logic [  8:0] sched_lcfg_out_ch,
    input  logic [ 15:0] sched_lcfg_p_offset,
    input  logic         sched_lcfg_in_buf,
    input  logic [  9:0] sched_lcfg_out_plane_words,
    input  logic [  5:0] sched_lcfg_sub_rows,
    input  logic [  2:0] sched_lcfg_pitch_log2,
    input  logic [  5:0] sched_lcfg_sub_words,
    input  logic         sched_lcfg_out_vector,
    input  logic         sched_lcfg_last,
    input  logic         sched_lcfg_stream,
    input  logic [  9:0] sched_lcfg_out_base,
    output logic         post_slot_req,
    output logic [  9:0] post_slot_addr,
    input  logic         dma_slot_gnt,
    input  logic         dma_slot_rvalid,
    input  logic [255:0] dma_slot_rdata,
    output logic         post_wr_valid,
    output logic         post_wr_buf,
    output logic [  9:0] post_wr_word,
    output logic [511:0] post_wr_data,
    output logic         post_tile_done,
    output logic         post_layer_done,
    output logic         post_logit_valid,
    output logic [  3:0] post_logit_class,
    output logic [  7:0] post_logit_value,
    output logic         post_logit_last
);

  logic          col_out_valid;
  logic          post_in_ready;
  logic          col_out_eop;
  logic [   7:0] col_out_oc;
  logic [   9:0] col_out_tile;
  logic [   8:0] col_out_empty;
  logic [1535:0] col_out_acc;

  tv_col u_col (
      .clk          (clk),
      .rst_n        (rst_n),
      .act_out_valid(act_out_valid),
      .act_out_data (act_out_data),
      .act_out_tag  (act_out_tag),
      .col_stall    (col_stall),
      .col_retire   (col_retire),
      .col_out_valid(col_out_valid),
      .post_in_ready(post_in_ready),
      .col_out_eop  (col_out_eop),
      .col_out_oc   (col_out_oc),
      .col_out_tile (col_out_tile),
      .col_out_empty(col_out_empty),
      .col_out_acc  (col_out_acc)
  );

  tv_post u_post (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_lcfg_valid          (sched_lcfg_valid),
      .post_lcfg_ready           (post_lcfg_ready),
      .sched_lcfg_kind           (sched_lcfg_kind),
      .sched_lcfg_clamp          (sched_lcfg_clamp),
      .sched_lcfg_relu6_max      (sched_lcfg_relu6_max),
      .sched_lcfg_out_ch         (sched_lcfg_out_ch),
      .sched_lcfg_p_offset       (sched_lcfg_p_offset),
      .sched_lcfg_in_buf         (sched_lcfg_in_buf),
      .sched_lcfg_out_plane_words(sched_lcfg_out_plane_words),
      .sched_lcfg_sub_rows       (sched_lcfg_sub_rows),
      .sched_lcfg_pitch_log2     (sched_lcfg_pitch_log2),
      .sched_lcfg_sub_words      (sched_lcfg_sub_words),
      .sched_lcfg_out_vector     (sched_lcfg_out_vector),
      .sched_lcfg_last           (sched_lcfg_last),
      .sched_lcfg_stream         (sched_lcfg_stream),
      .sched_lcfg_out_base       (sched_lcfg_out_base),
      .col_out_valid             (col_out_valid),
      .post_in_ready             (post_in_ready),
      .col_out_eop               (col_out_eop),
      .col_out_oc                (col_out_oc),
      .col_out_tile              (col_out_tile),
      .col_out_empty             (col_out_empty),
      .col_out_acc               (col_out_acc),
      .post_slot_req             (post_slot_req),
      .post_slot_addr            (post_slot_addr),
      .dma_slot_gnt              (dma_slot_gnt),
      .dma_slot_rvalid           (dma_slot_rvalid),
      .dma_slot_rdata            (dma_slot_rdata),
      .post_wr_valid             (post_wr_valid),
      .post_wr_buf               (post_wr_buf),
      .post_wr_word              (post_wr_word),
      .post_wr_data              (post_wr_data),
      .post_tile_done            (post_tile_done),
      .post_layer_done           (post_layer_done),
      .post_logit_valid          (post_logit_valid),
      .post_logit_class          (post_logit_class),
      .post_logit_value          (post_logit_value),
      .post_logit_last           (post_logit_last)
  );

endmodule
