// Bound checkers for tv_mel

module tv_mel_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        mel_frame_valid,
    input logic [31:0] mel_frame_hop,
    input logic [31:0] mel_hop,
    input logic        sched_frame_ack,
    input logic        sched_copy_hold,
    input logic        sched_ring_rd_valid,
    input logic        mel_ring_rd_ready,
    input logic        mel_ring_rvalid,
    input logic        reg_mtab_rd,
    input logic        mel_mtab_rvalid,
    input logic        mel_feat_wr_valid,
    input logic        mel_feat_wr_chan,
    input logic [ 5:0] mel_feat_wr_band,
    input logic [31:0] mel_feat_wr_hop
);

  // Frame handshake
  a_valid_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mel_frame_valid && !sched_frame_ack) |=> mel_frame_valid);

  a_drop_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mel_frame_valid && sched_frame_ack) |=> !mel_frame_valid);

  a_hop_is_count :
  assert property (@(posedge clk) disable iff (!rst_n) mel_frame_valid |-> mel_frame_hop == mel_hop);

  a_hop_step :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mel_frame_valid
  ) |-> mel_hop == $past(
      mel_hop
  ) + 32'd1);

  a_hop_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(
      mel_frame_valid
  ) |-> $stable(
      mel_hop
  ));

  a_frame_after_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mel_frame_valid
  ) |-> $past(
      mel_feat_wr_valid && mel_feat_wr_chan && mel_feat_wr_band == 6'd39
  ));

  // Rings are written only when free
  a_no_write_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mel_feat_wr_valid |-> !sched_copy_hold && !mel_frame_valid);

  a_write_burst :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mel_feat_wr_valid
  ) |-> mel_feat_wr_valid [* 80] ##1 !mel_feat_wr_valid);

  a_write_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) (mel_feat_wr_valid && $past(
      mel_feat_wr_valid
  )) |-> mel_feat_wr_chan != $past(
      mel_feat_wr_chan
  ));

  a_write_hop :
  assert property (@(posedge clk) disable iff (!rst_n)
      mel_feat_wr_valid |-> mel_feat_wr_hop == mel_hop + 32'd1);

  a_no_copy_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n) mel_feat_wr_valid |-> !mel_ring_rd_ready);

  // Fixed latencies
  a_ring_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_ring_rd_valid && mel_ring_rd_ready) |-> ##5 mel_ring_rvalid);

  a_ring_rvalid_source :
  assert property (@(posedge clk) disable iff (!rst_n) mel_ring_rvalid |-> $past(
      sched_ring_rd_valid && mel_ring_rd_ready, 5
  ));

  a_table_latency :
  assert property (@(posedge clk) disable iff (!rst_n) reg_mtab_rd |-> ##2 mel_mtab_rvalid);

  a_table_rvalid_source :
  assert property (@(posedge clk) disable iff (!rst_n) mel_mtab_rvalid |-> $past(reg_mtab_rd, 2));

  // tv_sched side of the handshake
  a_ack_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sched_frame_ack |-> mel_frame_valid);

  a_hold_rises_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sched_copy_hold) |-> sched_frame_ack);

  c_hold_with_frame_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) sched_copy_hold && !mel_frame_valid);

endmodule

module tv_mel_queue_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] occupancy,
    input logic       bin_valid,
    input logic       bin_pop,
    input logic       fft_bin_valid,
    input logic       mel_bin_ready
);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 4'd8);

  a_pop_needs_bin :
  assert property (@(posedge clk) disable iff (!rst_n) bin_pop |-> bin_valid);

  c_bins_backed_up :
  cover property (@(posedge clk) disable iff (!rst_n) fft_bin_valid && !mel_bin_ready);

endmodule

module tv_mel_walk_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_read_q,
    input logic       entry_push_ready,
    input logic       entry_pop,
    input logic       entry_valid,
    input logic       acc_rd_valid,
    input logic       acc_full,
    input logic       valid_a1,
    input logic [5:0] band_a1
);

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_read_q |-> entry_push_ready);

  a_entry_pop_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> entry_valid);

  a_read_only_full_frame :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_valid |-> acc_full);

  a_band_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_a1 |-> band_a1 <= 6'd39);

endmodule

bind tv_mel tv_mel_sva u_tv_mel_sva (.*);
bind tv_mel_power tv_mel_queue_sva u_tv_mel_queue_sva (.*);
bind tv_mel_walk tv_mel_walk_sva u_tv_mel_walk_sva (.*);
