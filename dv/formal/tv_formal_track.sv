// Tracked entry of a queue, for the order and no-loss proofs
// At any accepted push that pick selects, the entry's data and the number of
// entries ahead of it are kept. Each pop counts down until the entry is at
// the head, and the next pop takes it out for good.
module tv_formal_track #(
    parameter integer DATA_W  = 4,
    parameter integer AHEAD_W = 3
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               pick,
    input  logic               push,
    input  logic [ DATA_W-1:0] push_data,
    input  logic               pop,
    input  logic [AHEAD_W-1:0] count,
    output logic               tracking,
    output logic               head,
    output logic [ DATA_W-1:0] data,
    output logic [AHEAD_W-1:0] ahead
);

  logic done;
  assign head = tracking && (ahead == '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      done <= 1'b0;
      data <= '0;
      ahead <= '0;
    end else if (!tracking && !done) begin
      if (push && pick) begin
        tracking <= 1'b1;
        data <= push_data;
        ahead <= count - pop;
      end
    end else if (tracking && pop) begin
      if (head) begin
        tracking <= 1'b0;
        done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

endmodule
