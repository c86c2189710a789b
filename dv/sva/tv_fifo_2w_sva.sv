// Checks for the two-write-port FIFO, bound to every instance
module tv_fifo_2w_sva #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push0_valid,
    input logic             push0_ready,
    input logic [WIDTH-1:0] push0_data,
    input logic             push1_valid,
    input logic             push1_ready,
    input logic [WIDTH-1:0] push1_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [ ADDR_W:0] level
);

  // Same reset handling as the one-port FIFO's checker, because the clock
  // may be gated across a reset
  logic reset_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  // Occupancy and ports
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
  a_push1_with_push0 :
  assert property (@(posedge clk) disable iff (!rst_n) push1_valid |-> push0_valid);
  a_push0_room :
  assert property (@(posedge clk) disable iff (!rst_n) push0_valid |-> push0_ready);
  a_push1_room :
  assert property (@(posedge clk) disable iff (!rst_n) push1_valid |-> push1_ready);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (level != 0));
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) 1'b1 |=> level == $past(
      level
  ) + $past(
      push0_valid && push0_ready
  ) + $past(
      push0_valid && push0_ready && push1_valid && push1_ready
  ) - $past(
      pop_valid && pop_ready
  ));

  // Reference queue: entries leave in the order they came, port 0 first
  logic [WIDTH-1:0] model[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop_valid && pop_ready && model.size() != 0) void'(model.pop_front());
      if (push0_valid && push0_ready) model.push_back(push0_data);
      if (push0_valid && push0_ready && push1_valid && push1_ready) model.push_back(push1_data);
    end
  end

  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
                   pop_valid && model.size() != 0 |-> pop_data == model[0]);

  c_two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) push0_valid && push1_valid);
  c_two_pushes_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push1_valid && pop_valid && pop_ready);

endmodule

bind tv_fifo_2w tv_fifo_2w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tv_fifo_2w_sva (.*);
