// Bound checkers for tv_pcm

module tv_pcm_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       tvalid,
    input logic       tready,
    input logic       reg_run,
    input logic       fft_in_ready,
    input logic       pcm_frame_valid,
    input logic       pcm_frame_first,
    input logic       pcm_frame_last,
    input logic [3:0] pcm_frame_exp0,
    input logic [3:0] pcm_frame_exp1,
    input logic [3:0] fifo_level,
    input logic       fifo_pop_valid,
    input logic       pop_fire,
    input logic [1:0] hops_ahead,
    input logic       valid_s3,
    input logic       read_active,
    input logic       exp_valid,
    input logic       expq_push_ready,
    input logic [2:0] expq_level,
    input logic       start_frame
);

  // Stream handshake
  always @(posedge clk) begin
    if (!rst_n) assert (!tready);
  end

  a_ready_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) tready |-> reg_run);

  a_ready_is_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) reg_run |-> (tready == (fifo_level != 4'd8)));

  // Ingress FIFO and pending frames
  a_pop_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> fifo_pop_valid);

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hops_ahead <= 2'd3);

  a_pending_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid |-> expq_push_ready);

  a_pending_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) expq_level <= 3'd3);

  // One-port ring: writes never meet the readout
  a_ring_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_s3 && read_active));

  a_no_pop_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) read_active |-> !pop_fire);

  // Frame timing
  a_start_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start_frame |-> fft_in_ready);

  a_start_to_first :
  assert property (@(posedge clk) disable iff (!rst_n) start_frame |-> ##6 pcm_frame_first);

  a_rise_is_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pcm_frame_valid) |-> pcm_frame_first);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcm_frame_first |-> pcm_frame_valid [* 512] ##1 !pcm_frame_valid);

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n) pcm_frame_first |-> ##511 pcm_frame_last);

  a_flags_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pcm_frame_first || pcm_frame_last) |-> pcm_frame_valid);

  a_exponents_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pcm_frame_valid && !pcm_frame_first) |->
      $stable(
      pcm_frame_exp0
  ) && $stable(
      pcm_frame_exp1
  ));

  // tv_fft keeps its ready until the frame's first sample
  a_fft_holds_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pcm_frame_first |-> fft_in_ready);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_level == 4'd8);
  c_three_pending :
  cover property (@(posedge clk) disable iff (!rst_n) hops_ahead == 2'd3);

endmodule

bind tv_pcm tv_pcm_sva u_tv_pcm_sva (.*);
