// Synchronous FIFO with show-ahead output, built from flops.
// DEPTH must be a power of two.
module tv_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,
    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,
    output wire [ ADDR_W:0] level
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W:0] wr_ptr;
  reg [ADDR_W:0] rd_ptr;

  wire push_fire = push_valid & push_ready;
  wire pop_fire = pop_valid & pop_ready;

  assign level = wr_ptr - rd_ptr;
  assign push_ready = (level != DEPTH[ADDR_W:0]);
  assign pop_valid = (level != {(ADDR_W + 1) {1'b0}});
  assign pop_data = mem[rd_ptr[ADDR_W-1:0]];

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {(ADDR_W + 1) {1'b0}};
      rd_ptr <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push_fire) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push_fire) begin
      mem[wr_ptr[ADDR_W-1:0]] <= push_data;
    end
  end

endmodule
