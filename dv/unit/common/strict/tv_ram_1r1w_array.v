// Strict one-read-one-write RAM model for unit tests
// The output is right only in the cycle after a read and inverted in every
// other cycle, so logic that samples it late reads wrong data.
module tv_ram_1r1w_array #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] word;
  reg fresh;

  always @(posedge clk) begin
    fresh <= rd_en;
    if (rd_en) begin
      word <= mem[rd_addr];
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  assign rd_data = fresh ? word : ~word;

endmodule
