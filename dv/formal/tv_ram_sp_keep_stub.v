// One-port RAM stand-in that stores a single row, chosen freely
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

  // Every other row reads free data, so a proof over the kept row holds for
  // any contents of the rest. kept_row has no reset or initial value and
  // only holds itself, so the solver picks it once, and the harness pins it
  // to the row of the word it tracks.
  reg [ADDR_W-1:0] kept_row;
  (* anyseq *) reg [WIDTH-1:0] free_data;
  reg [WIDTH-1:0] kept_data;
  reg kept_read;

  always @(posedge clk) begin
    kept_row <= kept_row;
    if (en && we && addr == kept_row) begin
      kept_data <= wdata;
    end
    kept_read <= en && !we && addr == kept_row;
  end

  assign rdata = kept_read ? kept_data : free_data;

endmodule
