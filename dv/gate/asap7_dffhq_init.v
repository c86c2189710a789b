// Simulation model of the ASAP7 flop without reset (DFFHQx4_ASAP7_75t_R)
// whose state starts at a random value instead of X, as the RTL tests start
// every register without reset at a random value. It takes the place of the
// library's model in the netlist tests that ask for it (run.sh with
// GATE_INIT=random). The function is the library's: Q takes D at the rising
// edge of CLK, and an unknown D, or a clock edge from or to X with D unlike
// Q, gives an unknown Q. The state is a UDP like the library's, set or
// cleared by a 10 ps pulse at time 0. The values come from Icarus's $random
// sequence, so every run starts from the same state.
`timescale 1ns / 10ps

primitive tv_gate_dff_init (q, d, clk, clear_n, set_n);
  output q;
  reg q;
  input d, clk, clear_n, set_n;
  table
    // d clk  clear_n set_n : q : q+
       ?  ?    0       ?    : ? : 0 ;
       ?  ?    1       0    : ? : 1 ;
       0  r    1       1    : ? : 0 ;
       1  r    1       1    : ? : 1 ;
       0  (0x) 1       1    : 0 : 0 ;
       1  (0x) 1       1    : 1 : 1 ;
       0  (x1) 1       1    : 0 : 0 ;
       1  (x1) 1       1    : 1 : 1 ;
       ?  (?0) 1       1    : ? : - ;
       ?  (1x) 1       1    : ? : - ;
       *  ?    1       1    : ? : - ;
       ?  ?    (?1)    1    : ? : - ;
       ?  ?    1       (?1) : ? : - ;
  endtable
endprimitive

`celldefine
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;

  reg clear_n, set_n;

  initial begin
    clear_n = 1'b1;
    set_n   = 1'b1;
    if ($random & 1) set_n = 1'b0;
    else clear_n = 1'b0;
    #0.01;
    clear_n = 1'b1;
    set_n   = 1'b1;
  end

  tv_gate_dff_init u_state (Q, D, CLK, clear_n, set_n);
endmodule
`endcelldefine
