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
    input logic       reg_evt_pop,
    input logic       dec_warm,
    input logic       evt_push,
    input logic       history_write,
    input logic [4:0] hist_count   [ 2],
    input logic [31:0] class_on,
    input logic [7:0] refr_count   [32]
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

  // A warm-up decision changes no history, count, hysteresis or refractory
  // state and pushes no event
  a_warm_no_row_write :
  assert property (running && dec_warm |-> !history_write);
  a_warm_no_event :
  assert property (running && dec_warm |-> !evt_push);
  logic [255:0] refr_flat;
  logic [  9:0] count_flat;
  always_comb begin
    for (int s = 0; s < 32; s++) refr_flat[s*8+:8] = refr_count[s];
    for (int m = 0; m < 2; m++) count_flat[m*5+:5] = hist_count[m];
  end
  a_warm_state_held :
  assert property (running && dec_warm |=> $stable(class_on) && $stable(refr_flat) &&
      $stable(count_flat));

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
  c_warm_decision :
  cover property (det_done && dec_warm);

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
    .reg_evt_pop     (reg_evt_pop),
    .dec_warm        (dec_warm),
    .evt_push        (evt_push),
    .history_write   (u_smooth.u_history.wr_en),
    .hist_count      (hist_count),
    .class_on        (class_on),
    .refr_count      (refr_count)
);

// Event FIFO against a reference queue: order kept, nothing lost or
// duplicated, and a push meets a full FIFO only when no pop frees a place
module tv_det_fifo_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        push,
    input logic [44:0] push_data,
    input logic        pop,
    input logic        stored,
    input logic        dropped,
    input logic [ 4:0] count,
    input logic [44:0] head
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [44:0] model[$];
  logic [44:0] model_head;
  int model_count;
  wire pop_taken = pop && (model_count != 0);
  wire accept = push && ((model_count != 16) || pop_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop_taken) void'(model.pop_front());
      if (accept) model.push_back(push_data);
    end
  end

  always_comb begin
    model_count = model.size();
    model_head  = (model.size() != 0) ? model[0] : '0;
  end

  a_count_exact : assert property (int'(count) == model_count);
  a_head_order : assert property (count != 0 |-> head == model_head);
  a_stored_exact : assert property (1'b1 |=> stored == $past(accept));
  a_dropped_exact : assert property (1'b1 |=> dropped == $past(push && !accept));

endmodule

bind tv_det_fifo tv_det_fifo_sva u_det_fifo_sva (.*);

// Smoothing: the registered row mask and reciprocal lag depth by one cycle, so
// depth must hold while a posterior is in the pipeline
module tv_det_smooth_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] depth,
    input logic       read_valid_h1,
    input logic       row_valid_h2,
    input logic       sum_valid_h3
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_depth_held :
  assert property (read_valid_h1 || row_valid_h2 || sum_valid_h3 |-> $stable(depth));
  a_depth_range :
  assert property (read_valid_h1 |-> depth inside {[1 : 16]});

endmodule

bind tv_det_smooth tv_det_smooth_sva u_det_smooth_sva (.*);
