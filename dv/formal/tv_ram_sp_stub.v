// One-port RAM stand-in for proofs that never read the stored words.
// The read data is left free, so a proof over it holds for any contents.
module tv_ram_sp #(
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

  (* anyseq *) reg [WIDTH-1:0] free_data;

  wire unused_inputs = ^{clk, en, we, addr, wdata};
  assign rdata = free_data;

endmodule
