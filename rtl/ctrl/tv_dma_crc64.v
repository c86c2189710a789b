// CRC-32 update over one 64-bit beat, byte 0 in bits 7:0, LSB first.
// Each output bit is the XOR of a fixed subset of the state and data bits.
// The subsets are worked out at elaboration by running the serial CRC on
// every unit vector, so synthesis sees 32 flat XOR trees and no chain.
module tv_dma_crc64 (
    crc_in,
    data,
    crc_out
);

  `include "tv_dma_defs.vh"

  input wire [31:0] crc_in;
  input wire [63:0] data;
  output wire [31:0] crc_out;

  localparam integer INPUTS = 96;

  function [31:0] crc_serial;
    input [31:0] state;
    input [63:0] bits;
    integer i;
    reg [31:0] value;
    begin
      value = state;
      for (i = 0; i < 64; i = i + 1) begin
        value = (value >> 1) ^ ((value[0] ^ bits[i]) ? TV_CRC_POLY : 32'd0);
      end
      crc_serial = value;
    end
  endfunction

  function [32*INPUTS-1:0] crc_matrix;
    input integer unused_seed;
    integer i;
    integer j;
    reg [INPUTS-1:0] unit;
    reg [31:0] column;
    begin
      crc_matrix = {32 * INPUTS{1'b0}};
      for (i = 0; i < INPUTS; i = i + 1) begin
        unit = {INPUTS{1'b0}};
        unit[i] = 1'b1;
        column = crc_serial(unit[31:0], unit[INPUTS-1:32]);
        for (j = 0; j < 32; j = j + 1) begin
          crc_matrix[j*INPUTS+i] = column[j];
        end
      end
    end
  endfunction

  localparam [32*INPUTS-1:0] MATRIX = crc_matrix(0);

  wire [INPUTS-1:0] inputs = {data, crc_in};

  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_bit
      assign crc_out[j] = ^(inputs & MATRIX[j*INPUTS+:INPUTS]);
    end
  endgenerate

endmodule
