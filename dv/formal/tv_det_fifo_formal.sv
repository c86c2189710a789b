// Formal harness for the tv_det event FIFO at its real size
module tv_det_fifo_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        push,
    input logic [44:0] push_data,
    input logic        pop,
    input logic        track_pick
);

  localparam integer DEPTH = 16;

  logic stored;
  logic dropped;
  logic [4:0] count;
  logic [44:0] head;

  tv_det_fifo dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .stored   (stored),
      .dropped  (dropped),
      .count    (count),
      .head     (head)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Expected acceptance: a pop frees room in the same cycle
  logic [4:0] shadow_count;
  wire pop_taken = pop && (shadow_count != 0);
  wire accept = push && ((shadow_count != DEPTH) || pop_taken);

  logic accept_past;
  logic drop_past;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '0;
      accept_past <= 1'b0;
      drop_past <= 1'b0;
    end else begin
      shadow_count <= shadow_count + accept - pop_taken;
      accept_past <= accept;
      drop_past <= push && !accept;
    end
  end

  // Tracked event
  logic tracking;
  logic track_head;
  logic [44:0] track_data;
  logic [4:0] track_ahead;

  tv_formal_track #(
      .DATA_W (45),
      .AHEAD_W(5)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (track_pick),
      .push     (accept),
      .push_data(push_data),
      .pop      (pop_taken),
      .count    (shadow_count),
      .tracking (tracking),
      .head     (track_head),
      .data     (track_data),
      .ahead    (track_ahead)
  );

  wire [3:0] track_index = dut.rd_ptr[3:0] + track_ahead[3:0];

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Count, stored and dropped exact
      assert (count == shadow_count);
      assert (shadow_count <= DEPTH);
      assert (stored == accept_past);
      assert (dropped == drop_past);
      assert (!(stored && dropped));

      // Order kept, nothing lost or duplicated
      assert (!tracking || track_ahead < shadow_count);
      assert (!track_head || head == track_data);

      // Stored copy of the tracked event, needed for induction
      assert (!tracking || dut.entry[track_index] == track_data);
    end
  end

endmodule
