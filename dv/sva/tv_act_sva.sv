// Bound checker for tv_act
module tv_act_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         loop_rd_valid,
    input logic         act_rd_ready,
    input logic         loop_rd_buf,
    input logic [  9:0] loop_rd_word,
    input logic [  5:0] loop_rd_offset,
    input logic [ 63:0] loop_rd_mask,
    input logic         loop_rd_bcast,
    input logic [289:0] loop_rd_tag,
    input logic         col_stall,
    input logic         act_out_valid,
    input logic [511:0] act_out_data,
    input logic [289:0] act_out_tag,
    input logic         post_wr_valid,
    input logic         post_wr_buf,
    input logic         sched_copy_wr_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // The clock is gated, so a reset can come and go between two edges. We
  // hold the checks off for a few edges after any reset to drop attempts
  // that started before it.
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  wire rd_fire = loop_rd_valid && act_rd_ready;
  wire wr_any = post_wr_valid || sched_copy_wr_valid;
  wire wr_buf = sched_copy_wr_valid ? 1'b0 : post_wr_buf;

  // Write ports
  a_copy_post_exclusive :
  assert property (!(post_wr_valid && sched_copy_wr_valid));

  a_write_blocks_read :
  assert property (wr_any && (wr_buf == loop_rd_buf) |-> !act_rd_ready);

  a_stall_blocks_read :
  assert property (col_stall |-> !act_rd_ready);

  // Read request held until taken
  a_request_stable :
  assert property (loop_rd_valid && !act_rd_ready |=> loop_rd_valid && $stable(
      loop_rd_buf
  ) && $stable(
      loop_rd_word
  ) && $stable(
      loop_rd_offset
  ) && $stable(
      loop_rd_mask
  ) && $stable(
      loop_rd_bcast
  ) && $stable(
      loop_rd_tag
  ));

  // Output frozen under stall
  a_output_frozen :
  assert property (act_out_valid && col_stall |=> act_out_valid && $stable(
      act_out_data
  ) && $stable(
      act_out_tag
  ));

  // Fixed latency of four advancing cycles
  a_latency :
  assert property (rd_fire ##1 (!col_stall) [* 3] |=> act_out_valid);

  c_read_under_write :
  cover property (loop_rd_valid && wr_any && (wr_buf != loop_rd_buf) && rd_fire);
  c_broadcast :
  cover property (rd_fire && loop_rd_bcast);

endmodule

bind tv_act tv_act_sva u_tv_act_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .loop_rd_valid      (loop_rd_valid),
    .act_rd_ready       (act_rd_ready),
    .loop_rd_buf        (loop_rd_buf),
    .loop_rd_word       (loop_rd_word),
    .loop_rd_offset     (loop_rd_offset),
    .loop_rd_mask       (loop_rd_mask),
    .loop_rd_bcast      (loop_rd_bcast),
    .loop_rd_tag        (loop_rd_tag),
    .col_stall          (col_stall),
    .act_out_valid      (act_out_valid),
    .act_out_data       (act_out_data),
    .act_out_tag        (act_out_tag),
    .post_wr_valid      (post_wr_valid),
    .post_wr_buf        (post_wr_buf),
    .sched_copy_wr_valid(sched_copy_wr_valid)
);
