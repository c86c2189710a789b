// Stand-in for the CRC-32 update in the tv_dma proof.
// The proof checks which beats are folded and in what order, which does not
// depend on the update function, so a rotate and XOR replaces the XOR trees
// that slow the solver down. The real function is checked in simulation.
module tv_dma_crc64 (
    crc_in,
    data,
    crc_out
);

  input wire [31:0] crc_in;
  input wire [63:0] data;
  output wire [31:0] crc_out;

  assign crc_out = {crc_in[30:0], crc_in[31]} ^ data[31:0] ^ {data[62:32], data[63]};

endmodule
