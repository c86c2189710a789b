// Bound checkers for tv_reg: APB completer rules and the descriptor queue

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
    input logic        reg_mtab_wr,
    input logic        reg_mtab_rd,
    input logic        reg_evt_pop,
    input logic        reg_load_valid,
    input logic        reg_bind_valid,
    input logic        reg_thresh_valid,
    input logic        det_busy,
    input logic        dma_load_done
);

  localparam logic [11:0] TabData = 12'h074;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) a_quiet_in_reset : assert (!pready && !irq);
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
    input logic       reg_thresh_valid
);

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

endmodule

bind tv_reg tv_reg_sva u_tv_reg_sva (.*);
bind tv_reg_dispatch tv_reg_queue_sva u_tv_reg_queue_sva (.*);
