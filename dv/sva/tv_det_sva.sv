// Checkers for tv_det, bound into every instance

module tv_det_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       sched_det_start,
    input logic [4:0] sched_det_nclass,
    input logic [1:0] sched_det_clear,
    input logic       post_logit_valid,
    input logic       post_logit_last,
    input logic       det_busy,
    input logic       det_done,
    input logic       reg_thresh_valid,
    input logic       running,
    input logic       det_evt_push,
    input logic       det_err_ovf,
    input logic [4:0] det_evt_count,
    input logic       reg_evt_pop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Requests from tv_sched
  a_start_when_idle :
  assert property (sched_det_start |-> !det_busy);
  a_nclass_range :
  assert property (sched_det_start |-> sched_det_nclass inside {[1 : 16]});
  a_clear_when_idle :
  assert property (|sched_det_clear |-> !running);

  // Thresholds never change during a decision
  a_thresh_held :
  assert property (reg_thresh_valid |-> !det_busy);

  // Done and busy
  a_done_while_busy :
  assert property (det_done |-> det_busy);
  a_busy_after_start :
  assert property (sched_det_start |=> det_busy);
  a_busy_until_done :
  assert property (det_busy && !det_done |=> det_busy);
  a_idle_after_done :
  assert property (det_done && !sched_det_start |=> !det_busy);

  // Event FIFO
  a_count_range :
  assert property (det_evt_count <= 16);
  a_push_or_drop :
  assert property (!(det_evt_push && det_err_ovf));
  a_drop_only_full :
  assert property (det_err_ovf |-> $past(det_evt_count) == 16);
  a_count_step :
  assert property (1'b1 |=> det_evt_count == $past(
      det_evt_count
  ) + (det_evt_push ? 1 : 0) - (($past(
      reg_evt_pop
  ) && $past(
      det_evt_count
  ) != 0) ? 1 : 0));

  c_overflow :
  cover property (det_err_ovf);
  c_full_push_pop :
  cover property (det_evt_count == 16 && reg_evt_pop ##1 det_evt_push);
  c_logits_first :
  cover property (post_logit_valid && post_logit_last && !det_busy);

endmodule

bind tv_det tv_det_sva u_det_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_det_start (sched_det_start),
    .sched_det_nclass(sched_det_nclass),
    .sched_det_clear (sched_det_clear),
    .post_logit_valid(post_logit_valid),
    .post_logit_last (post_logit_last),
    .det_busy        (det_busy),
    .det_done        (det_done),
    .reg_thresh_valid(reg_thresh_valid),
    .running         (running),
    .det_evt_push    (det_evt_push),
    .det_err_ovf     (det_err_ovf),
    .det_evt_count   (det_evt_count),
    .reg_evt_pop     (reg_evt_pop)
);
