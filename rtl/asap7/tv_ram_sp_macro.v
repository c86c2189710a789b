// One-port RAM built from ASAP7 fakeram macros, used for synthesis only.
// Width is tiled across macros and depth across banks selected by the upper
// address bits. The bank select is registered so read data is picked from the
// bank that was read.
module tv_ram_sp_macro #(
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

  // Macro choice
  localparam integer MACRO_W = (DEPTH <= 64) ? 256 : (WIDTH <= 32) ? 32 : (WIDTH <= 34) ? 34 : 256;
  localparam integer MACRO_D = (DEPTH <= 64) ? 64 : 256;
  localparam integer MACRO_A = (DEPTH <= 64) ? 6 : 8;
  localparam integer COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer BANKS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer PAD_W = COLUMNS * MACRO_W;

  wire [  PAD_W-1:0] wdata_padded = {{(PAD_W - WIDTH) {1'b0}}, wdata};
  wire [MACRO_A-1:0] row = addr[MACRO_A-1:0];
  wire [ BANK_W-1:0] bank;
  reg  [ BANK_W-1:0] bank_read;

  generate
    if (BANKS > 1) begin : g_bank_sel
      assign bank = addr[MACRO_A+BANK_W-1:MACRO_A];
    end else begin : g_one_bank
      assign bank = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (en && !we) begin
      bank_read <= bank;
    end
  end

  wire [PAD_W-1:0] bank_rdata[0:BANKS-1];

  genvar b, c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire bank_en = en && (bank == b);
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
        if (MACRO_D == 64) begin : g_64x256
          fakeram7_64x256 u_ram (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(row),
              .wd_in  (wdata_padded[c*MACRO_W+:MACRO_W]),
              .rd_out (bank_rdata[b][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 32) begin : g_256x32
          fakeram7_256x32 u_ram (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(row),
              .wd_in  (wdata_padded[c*MACRO_W+:MACRO_W]),
              .rd_out (bank_rdata[b][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 34) begin : g_256x34
          fakeram7_256x34 u_ram (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(row),
              .wd_in  (wdata_padded[c*MACRO_W+:MACRO_W]),
              .rd_out (bank_rdata[b][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_ram (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(row),
              .wd_in  (wdata_padded[c*MACRO_W+:MACRO_W]),
              .rd_out (bank_rdata[b][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

  assign rdata = bank_rdata[bank_read][WIDTH-1:0];

endmodule
