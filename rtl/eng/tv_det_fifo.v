// Event FIFO of tv_det.
// Unlike tv_fifo, a push into a full FIFO is stored when a pop happens in the
// same cycle, and a push that finds no room is reported as dropped.
module tv_det_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    stored,
    dropped,
    count,
    head
);

  `include "tv_defs.vh"
  `include "tv_det_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [44:0] push_data;
  input wire pop;
  output reg stored;
  output reg dropped;
  output wire [4:0] count;
  output wire [44:0] head;

  reg [TV_DET_EVT_W-1:0] entry[0:TV_EVENT_DEPTH-1];
  reg [TV_DET_EVT_ADDR_W:0] wr_ptr;
  reg [TV_DET_EVT_ADDR_W:0] rd_ptr;

  wire empty = (wr_ptr == rd_ptr);
  wire full = (wr_ptr[TV_DET_EVT_ADDR_W-1:0] == rd_ptr[TV_DET_EVT_ADDR_W-1:0]) && !empty;
  wire pop_fire = pop && !empty;
  wire push_fire = push && (!full || pop_fire);

  assign count = wr_ptr - rd_ptr;
  assign head  = empty ? {TV_DET_EVT_W{1'b0}} : entry[rd_ptr[TV_DET_EVT_ADDR_W-1:0]];

  // Pointers and reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {(TV_DET_EVT_ADDR_W + 1) {1'b0}};
      rd_ptr  <= {(TV_DET_EVT_ADDR_W + 1) {1'b0}};
      stored  <= 1'b0;
      dropped <= 1'b0;
    end else begin
      if (push_fire) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored  <= push_fire;
      dropped <= push && !push_fire;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push_fire) begin
      entry[wr_ptr[TV_DET_EVT_ADDR_W-1:0]] <= push_data;
    end
  end

endmodule
