// Strict one-port RAM model for unit tests
// The output is right only in the cycle after a read and inverted in every
// other cycle, so logic that samples it late reads wrong data.
module tv_ram_sp_array #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] word;
  reg fresh;

  always @(posedge clk) begin
    fresh <= en && !we;
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
        word <= wdata;
      end else begin
        word <= mem[addr];
      end
    end
  end

  assign rdata = fresh ? word : ~word;

endmodule
