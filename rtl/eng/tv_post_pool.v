// Lane sums for global pooling.
// A bank enters the adder tree straight from the head staging entry, which
// is freed in the same cycle. Two registered stages of four-input adds and a
// final add lead into a queue of sums, from which the dispatcher issues the
// pooled channels in order. A bank may enter while the tree and the queue
// hold fewer than POOL_DEPTH sums, so a sum never finds the queue full.
module tv_post_pool (
    clk,
    rst_n,
    pool_enter,
    head_acc,
    pool_pop,
    pool_room,
    pool_valid,
    pool_busy,
    pool_sum
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  localparam integer BANK_W = TV_LANES * TV_ACC_W;

  input wire clk;
  input wire rst_n;

  // Bank entering the tree, and the sum taken by a job
  input wire pool_enter;
  input wire [BANK_W-1:0] head_acc;
  input wire pool_pop;

  output wire pool_room;
  output wire pool_valid;
  output wire pool_busy;
  output wire [TV_ACC_W-1:0] pool_sum;

  // Tree
  reg [TV_ACC_W-1:0] tree_quad[0:15];
  reg [TV_ACC_W-1:0] tree_part[0:3];
  reg quad_valid;
  reg part_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_valid <= 1'b0;
      part_valid <= 1'b0;
    end else begin
      quad_valid <= pool_enter;
      part_valid <= quad_valid;
    end
  end

  integer p;
  always @(posedge clk) begin
    if (pool_enter) begin
      for (p = 0; p < 16; p = p + 1) begin
        tree_quad[p] <= head_acc[(4*p)*TV_ACC_W+:TV_ACC_W] +
            head_acc[(4*p+1)*TV_ACC_W+:TV_ACC_W] + head_acc[(4*p+2)*TV_ACC_W+:TV_ACC_W] +
            head_acc[(4*p+3)*TV_ACC_W+:TV_ACC_W];
      end
    end
    if (quad_valid) begin
      for (p = 0; p < 4; p = p + 1) begin
        tree_part[p] <= tree_quad[4*p] + tree_quad[4*p+1] + tree_quad[4*p+2] + tree_quad[4*p+3];
      end
    end
  end

  wire [TV_ACC_W-1:0] tree_sum = tree_part[0] + tree_part[1] + tree_part[2] + tree_part[3];

  // Sum queue
  wire [TV_POST_POOL_ADDR_W:0] queue_level;
  // The room rule below keeps the queue from filling up
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  tv_fifo #(
      .WIDTH (TV_ACC_W),
      .DEPTH (TV_POST_POOL_DEPTH),
      .ADDR_W(TV_POST_POOL_ADDR_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(part_valid),
      .push_ready(queue_push_ready),
      .push_data (tree_sum),
      .pop_valid (pool_valid),
      .pop_ready (pool_pop),
      .pop_data  (pool_sum),
      .level     (queue_level)
  );

  wire [TV_POST_POOL_ADDR_W+1:0] pool_claimed = {1'b0, queue_level} +
      {{TV_POST_POOL_ADDR_W{1'b0}}, quad_valid} + {{TV_POST_POOL_ADDR_W{1'b0}}, part_valid};

  assign pool_room = (pool_claimed < TV_POST_POOL_DEPTH[TV_POST_POOL_ADDR_W+1:0]);
  assign pool_busy = quad_valid || part_valid || pool_valid;

endmodule
