// One-read-one-write RAM built from ASAP7 fakeregfile macros, used for
// synthesis only. Width is tiled across macros and depth across banks.
module tv_ram_1r1w_macro #(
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

  localparam integer MACRO_W = 64;
  localparam integer MACRO_D = 128;
  localparam integer MACRO_A = 7;
  localparam integer COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer BANKS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer PAD_W = COLUMNS * MACRO_W;

  wire [PAD_W-1:0] wr_padded = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire [BANK_W-1:0] rd_bank;
  wire [BANK_W-1:0] wr_bank;
  reg [BANK_W-1:0] rd_bank_read;
  wire [PAD_W-1:0] bank_rdata[0:BANKS-1];

  generate
    if (BANKS > 1) begin : g_bank_sel
      assign rd_bank = rd_addr[MACRO_A+BANK_W-1:MACRO_A];
      assign wr_bank = wr_addr[MACRO_A+BANK_W-1:MACRO_A];
    end else begin : g_one_bank
      assign rd_bank = 1'b0;
      assign wr_bank = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_read <= rd_bank;
    end
  end

  genvar b, c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
        fakeregfile_128x64 u_ram (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_bank == b)),
            .raddr_in (rd_addr[MACRO_A-1:0]),
            .rdata_out(bank_rdata[b][c*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_bank == b)),
            .waddr_in (wr_addr[MACRO_A-1:0]),
            .wdata_in (wr_padded[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end
  endgenerate

  assign rd_data = bank_rdata[rd_bank_read][WIDTH-1:0];

endmodule
