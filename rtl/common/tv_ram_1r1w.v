// One-read-one-write RAM wrapper.
// Read data is valid only in the cycle after a read, so users register it
// there. A read and a write of the same address in one cycle return the old
// data.
module tv_ram_1r1w #(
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

`ifdef TV_ASAP7_MACROS
  generate
    if (WIDTH * DEPTH > 4096) begin : g_macro
      tv_ram_1r1w_macro #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : g_flops
      tv_ram_1r1w_array #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_array (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end
  endgenerate
`else
  tv_ram_1r1w_array #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_array (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );
`endif

endmodule
