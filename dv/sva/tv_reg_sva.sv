// Bound checkers for tv_reg: APB completer rules, counters and the descriptor queue

module tv_reg_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        reg_run,
    input logic        reg_zero_skip,
    input logic        reg_mtab_wr,
    input logic        reg_mtab_rd,
    input logic        reg_evt_pop,
    input logic        reg_load_valid,
    input logic [ 1:0] reg_load_slot,
    input logic [15:0] reg_load_bytes,
    input logic [47:0] reg_slot_bytes,
    input logic        reg_bind_valid,
    input logic        reg_thresh_valid,
    input logic        det_busy,
    input logic        dma_load_done,
    input logic        sched_busy,
    input logic        sched_hop_done,
    input logic        wdec_drop_valid,
    input logic [15:0] wdec_drop_count,
    input logic [31:0] perf_dropped
);

  localparam logic [11:0] TabData = 12'h074;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) a_quiet_in_reset : assert (!pready && !irq);
    if (!rst_n) a_ctrl_reset : assert (reg_zero_skip && !reg_run);
  end

  // Requester rules the completer relies on
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_held_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite));

  // Completer rules
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && $past(rst_n) && !(paddr == TabData && !pwrite) |-> pready);

  a_table_locked :
  assert property (@(posedge clk) disable iff (!rst_n) reg_mtab_wr || reg_mtab_rd |-> !reg_run);

  a_table_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable && paddr == TabData && !pwrite && !reg_run |=> !pready);

  // Strobes last one cycle
  a_strobes_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_mtab_wr || reg_mtab_rd || reg_evt_pop || reg_load_valid || reg_bind_valid ||
      reg_thresh_valid |=> !(reg_mtab_wr || reg_mtab_rd || reg_evt_pop || reg_load_valid ||
                             reg_bind_valid || reg_thresh_valid));

  // Descriptor requests
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({reg_load_valid, reg_bind_valid, reg_thresh_valid}));

  a_thresh_idle : assert property (@(posedge clk) disable iff (!rst_n) reg_thresh_valid |-> !det_busy);

  logic load_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_open <= 1'b0;
    else if (reg_load_valid) load_open <= 1'b1;
    else if (dma_load_done) load_open <= 1'b0;
  end

  a_load_alone : assert property (@(posedge clk) disable iff (!rst_n) reg_load_valid |-> !load_open);

  // Each slot's size changes only with a load started into that slot
  logic [47:0] sizes_expected;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sizes_expected <= '0;
    else if (reg_load_valid && reg_load_slot != 2'd3)
      sizes_expected[16*reg_load_slot+:16] <= reg_load_bytes;
  end

  a_slot_sizes : assert property (@(posedge clk) disable iff (!rst_n) reg_slot_bytes == sizes_expected);

  // PERF_DROPPED takes the reports of one hop, and only at its end
  logic [31:0] drop_sum;
  wire  [31:0] drop_sum_next = drop_sum + ((wdec_drop_valid && sched_busy) ? 32'(wdec_drop_count) : 32'd0);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_sum <= '0;
    else drop_sum <= sched_hop_done ? '0 : drop_sum_next;
  end

  a_dropped_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(perf_dropped) |-> $past(sched_hop_done));
  a_dropped_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_hop_done |=> perf_dropped == $past(drop_sum_next));

endmodule

module tv_reg_queue_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       push_valid,
    input logic       push_ready,
    input logic [3:0] queue_level,
    input logic       pop,
    input logic       busy,
    input logic       done_valid,
    input logic       reg_load_valid,
    input logic       reg_bind_valid,
    input logic       reg_thresh_valid,
    input logic [127:0] push_data,
    input logic       head_valid,
    input logic [127:0] head,
    input logic [2:0] state,
    input logic [3:0] op,
    input logic       bind_replace,
    input logic [31:0] reg_load_src,
    input logic [15:0] reg_load_bytes,
    input logic [1:0] reg_load_slot,
    input logic       reg_bind_model,
    input logic [1:0] reg_bind_slot,
    input logic [1:0] sched_pending,
    input logic [2:0] sched_slot_busy,
    input logic       dma_load_done,
    input logic       det_busy
);

  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] Check = 3'd1;
  localparam logic [2:0] LoadWait = 3'd3;
  localparam logic [2:0] Thresh = 3'd5;
  localparam logic [2:0] Settle = 3'd7;

  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 4'd8);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level == 4'd8 |-> !push_ready);

  a_level_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> queue_level == $past(queue_level) + 4'($past(push_valid && push_ready)) -
                              4'($past(pop)));

  a_pop_nonempty : assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_level != 4'd0);

  a_requests_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_load_valid || reg_bind_valid || reg_thresh_valid |-> busy);

  a_done_after_pop : assert property (@(posedge clk) disable iff (!rst_n) pop |=> done_valid);

  // Descriptors leave in push order
  logic [127:0] model[$];
  logic [127:0] model_head;
  int model_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) void'(model.pop_front());
      if (push_valid && push_ready) model.push_back(push_data);
    end
  end

  always_comb begin
    model_level = model.size();
    model_head  = (model.size() != 0) ? model[0] : '0;
  end

  a_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (model_level != 8));
  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head == model_head);

  // The running descriptor is the head, with its own fields
  wire running = (state != Idle) && (state != Settle);
  a_running_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> head_valid && op == head[3:0] && reg_load_src == head[63:32] &&
      reg_load_bytes == head[79:64] && reg_load_slot == head[9:8] && reg_bind_slot == head[10:9]);

  // A head descriptor starts in the next cycle and takes at most four cycles
  // of its own besides waiting for tv_dma or tv_det
  logic [3:0] own_cycles;
  wire unit_wait = (state == LoadWait && !dma_load_done) || (state == Thresh && det_busy);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_cycles <= 4'd0;
    else if (state == Idle) own_cycles <= 4'd0;
    else if (running && !unit_wait && own_cycles != 4'hF) own_cycles <= own_cycles + 4'd1;
  end

  a_head_taken :
  assert property (@(posedge clk) disable iff (!rst_n) state == Idle && head_valid |=> state == Check);
  a_own_cycles : assert property (@(posedge clk) disable iff (!rst_n) own_cycles <= 4'd4);

  // Slot protection and one pending bind per model
  a_load_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_load_valid |-> !sched_slot_busy[reg_load_slot]);
  a_bind_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_bind_valid && sched_pending[reg_bind_model] |-> bind_replace);

endmodule

bind tv_reg tv_reg_sva u_tv_reg_sva (.*);
bind tv_reg_dispatch tv_reg_queue_sva u_tv_reg_queue_sva (.*);
