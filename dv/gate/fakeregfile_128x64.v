// fakeregfile_128x64 with the pins of its LEF view, for netlist simulation
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam integer DEPTH = 128;

  reg [63:0] mem[0:DEPTH-1];
  integer word;

  // Seeded random start
  // Without a seed the array and the output start at X.
  initial begin
    wait (tb_gate.init_ready === 1'b1);
    if (tb_gate.init_random) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] = {tb_gate.random_word(0), tb_gate.random_word(0)};
      end
      rdata_out = {tb_gate.random_word(0), tb_gate.random_word(0)};
    end
  end

  // Read port
  // A read of the word being written returns the old word. Read data is good
  // only in the cycle after a read, and a write cycle without a read drives X
  // so that logic which relies on the output holding is caught.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0 || wen_in !== 1'b0) begin
      rdata_out <= 64'bx;
    end
  end

  // Write port
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      // An unknown enable or address may have written anywhere
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= 64'bx;
      end
    end
  end

endmodule
