// Checkers for the shared FIFO, RAM and clock-gate wrappers

module tv_fifo_sva #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid,
    input logic              push_ready,
    input logic [ WIDTH-1:0] push_data,
    input logic              pop_valid,
    input logic              pop_ready,
    input logic [ WIDTH-1:0] pop_data,
    input logic [  ADDR_W:0] level
);

  // A reset can start and end between two edges of a gated clock, where no
  // disable iff is evaluated, so every attempt that spans it is dropped here
  logic reset_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  // Occupancy
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (level == DEPTH) |-> !push_ready);

  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (level == 0) |-> !pop_valid);

  // Level follows the handshakes
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      1'b1 |=> level == $past(level) + ($past(push_valid && push_ready) ? 1 : 0)
                                      - ($past(pop_valid && pop_ready) ? 1 : 0));

  // Head stays put until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      (pop_valid && !pop_ready) |=> pop_valid && (pop_data == $past(pop_data)));

  // Reference queue: order kept, nothing lost or duplicated
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] model_head;
  int model_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop_valid && pop_ready && model.size() != 0) void'(model.pop_front());
      if (push_valid && push_ready) model.push_back(push_data);
    end
  end

  always_comb begin
    model_level = model.size();
    model_head  = (model.size() != 0) ? model[0] : '0;
  end

  a_level_exact :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) int'(level) == model_level);
  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      push_ready == (model_level != DEPTH));
  a_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      pop_valid == (model_level != 0));
  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      pop_valid |-> pop_data == model_head);

  c_full : cover property (@(posedge clk) disable iff (!rst_n) level == DEPTH);

endmodule

module tv_ram_sp_sva #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en |-> (addr < DEPTH));

  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown(en) && (!en || !$isunknown({we, addr})));

endmodule

module tv_ram_1r1w_sva #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  a_rd_range :
  assert property (@(posedge clk) rd_en |-> (rd_addr < DEPTH));

  a_wr_range :
  assert property (@(posedge clk) wr_en |-> (wr_addr < DEPTH));

  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown({rd_en, wr_en}));

endmodule

module tv_clock_gate_sva (
    input logic clk,
    input logic enable,
    input logic test_en,
    input logic gclk
);

  // Enable is sampled while the clock is low, so it must be known at each edge
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(enable | test_en));

endmodule

bind tv_fifo tv_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tv_fifo_sva (.*);

bind tv_ram_sp_array tv_ram_sp_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tv_ram_sp_sva (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind tv_ram_1r1w_array tv_ram_1r1w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tv_ram_1r1w_sva (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind tv_clock_gate tv_clock_gate_sva u_tv_clock_gate_sva (.*);
