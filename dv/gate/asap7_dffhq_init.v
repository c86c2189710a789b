// Simulation model of the ASAP7 flop without reset (DFFHQx4_ASAP7_75t_R)
// whose state starts at a random value instead of X, as the RTL tests start
// every register without reset at a random value. It takes the place of the
// library's model in the netlist tests that ask for it (run.sh with
// GATE_INIT=random). The function is the library's: Q takes D at the rising
// edge of CLK, and an unknown D or clock gives an unknown Q. The values come
// from Icarus's $random sequence, so every run starts from the same state.
`timescale 1ns / 10ps
`celldefine
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;

  reg state;

  initial state = $random;

  always @(posedge CLK) begin
    state <= D;
  end

  // A clock edge from or to X leaves the state unknown, as in the library
  always @(CLK) begin
    if (CLK === 1'bx) begin
      state <= 1'bx;
    end
  end

  buf (Q, state);
endmodule
`endcelldefine
