// One-port SRAM macro model for netlist simulation
module tv_gate_sram #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] start_value;
  integer word;
  integer chunk;

  // Seeded random start
  // Without a seed the array and the output start at X.
  initial begin
    wait (tb_gate.init_ready === 1'b1);
    if (tb_gate.init_random) begin
      for (word = 0; word <= DEPTH; word = word + 1) begin
        for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) begin
          start_value = (start_value << 32) ^ tb_gate.random_word(0);
        end
        if (word < DEPTH) mem[word] = start_value;
        else rd_out = start_value;
      end
    end
  end

  // Read data is good only in the cycle after a read. A write drives X on
  // the output instead of holding it, so that logic which samples the RAM
  // later than that cycle shows up in simulation. Idle cycles hold, as the
  // macro's output latch does.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in !== 1'b0) begin
      // An unknown enable or address may have written anywhere
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
