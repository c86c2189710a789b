// Formal harness for tv_fifo
module tv_fifo_formal #(
    parameter integer WIDTH  = 4,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             track_pick
);

  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [ADDR_W:0] level;

  tv_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .level     (level)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;

  // Shadow occupancy
  logic [ADDR_W:0] count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= '0;
    else count <= count + push_fire - pop_fire;
  end

  // Tracked item, picked at any push
  logic tracking;
  logic track_head;
  logic [WIDTH-1:0] track_data;
  logic [ADDR_W:0] track_ahead;

  tv_formal_track #(
      .DATA_W (WIDTH),
      .AHEAD_W(ADDR_W + 1)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (track_pick),
      .push     (push_fire),
      .push_data(push_data),
      .pop      (pop_fire),
      .count    (count),
      .tracking (tracking),
      .head     (track_head),
      .data     (track_data),
      .ahead    (track_ahead)
  );

  wire [ADDR_W-1:0] track_index = dut.rd_ptr[ADDR_W-1:0] + track_ahead[ADDR_W-1:0];

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Flags and level exact
      assert (level == count);
      assert (count <= DEPTH);
      assert (push_ready == (count != DEPTH));
      assert (pop_valid == (count != 0));

      // Order kept, nothing lost or duplicated
      assert (!tracking || track_ahead < count);
      assert (!(track_head && pop_valid) || pop_data == track_data);

      // Stored copy of the tracked item, needed for induction
      assert (!tracking || dut.mem[track_index] == track_data);
    end
  end

endmodule
