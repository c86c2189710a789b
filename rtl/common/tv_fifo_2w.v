// Synchronous FIFO with two write ports and a show-ahead read, built from flops.
// Port 0 holds the older entry, and port 1 writes only together with it.
// DEPTH must be a power of two.
module tv_fifo_2w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push0_valid,
    output wire             push0_ready,
    input  wire [WIDTH-1:0] push0_data,
    input  wire             push1_valid,
    output wire             push1_ready,
    input  wire [WIDTH-1:0] push1_data,
    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,
    output wire [ ADDR_W:0] level
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W:0] wr_ptr;
  reg [ADDR_W:0] rd_ptr;

  wire push0_fire = push0_valid & push0_ready;
  wire push1_fire = push0_fire & push1_valid & push1_ready;
  wire pop_fire = pop_valid & pop_ready;
  wire [ADDR_W:0] wr_next = wr_ptr + 1'b1;

  assign level = wr_ptr - rd_ptr;
  assign push0_ready = level != DEPTH[ADDR_W:0];
  assign push1_ready = level < DEPTH[ADDR_W:0] - 1'b1;
  assign pop_valid = level != {(ADDR_W + 1) {1'b0}};
  assign pop_data = mem[rd_ptr[ADDR_W-1:0]];

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {(ADDR_W + 1) {1'b0}};
      rd_ptr <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push1_fire) begin
        wr_ptr <= wr_ptr + {{(ADDR_W - 1) {1'b0}}, 2'd2};
      end else if (push0_fire) begin
        wr_ptr <= wr_next;
      end
      if (pop_fire) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push0_fire) begin
      mem[wr_ptr[ADDR_W-1:0]] <= push0_data;
    end
    if (push1_fire) begin
      mem[wr_next[ADDR_W-1:0]] <= push1_data;
    end
  end

endmodule
