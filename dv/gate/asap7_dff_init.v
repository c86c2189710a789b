// Random-start models of the ASAP7 flops without reset, for netlist tests
// from a seeded random state (run.sh with GATE_SEED)
`timescale 1ns / 10ps

// Q takes D at the rising edge of CLK. An unknown D, or a clock edge from or
// to X with D unlike Q, gives an unknown Q, as in the library's model. The
// two extra pins set or clear the state once at time 0.
primitive tv_gate_dff_init(q, d, clk, clear_n, set_n);
  output q;
  reg q;
  input d, clk, clear_n, set_n;
  table
    // d clk  clear_n set_n : q : q+
    ? ? 0 ? : ? : 0;
    ? ? 1 0 : ? : 1;
    0 r 1 1 : ? : 0;
    1 r 1 1 : ? : 1;
    0 (0x) 1 1 : 0 : 0;
    1 (0x) 1 1 : 1 : 1;
    0 (x1) 1 1 : 0 : 0;
    1 (x1) 1 1 : 1 : 1;
    ? (?0) 1 1 : ? : -;
    ? (1x) 1 1 : ? : -;
    * ? 1 1 : ? : -;
    ? ? (?1) 1 : ? : -;
    ? ? 1 (?1) : ? : -;
  endtable
endprimitive

// Start value
// Each flop draws one bit from the testbench's seeded sequence once the seed
// is known, then releases the state to its clock. Without a seed it starts
// at X.
module tv_gate_dff_start (
    output reg clear_n,
    output reg set_n
);

  initial begin
    clear_n = 1'b1;
    set_n   = 1'b1;
    wait (tb_gate.init_ready === 1'b1);
    if (tb_gate.init_random) begin
      if (tb_gate.random_word(0) & 1) set_n = 1'b0;
      else clear_n = 1'b0;
      #0.01;
      clear_n = 1'b1;
      set_n   = 1'b1;
    end
  end

endmodule

`celldefine
module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D, CLK;

  wire clear_n, set_n;
  wire state;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  tv_gate_dff_init u_state (
      state,
      D,
      CLK,
      clear_n,
      set_n
  );
  not (QN, state);
endmodule
`endcelldefine

`celldefine
module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D, CLK;

  wire clear_n, set_n;
  wire state;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  tv_gate_dff_init u_state (
      state,
      D,
      CLK,
      clear_n,
      set_n
  );
  not (QN, state);
endmodule
`endcelldefine

`celldefine
module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D, CLK;

  wire clear_n, set_n;
  wire state;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  tv_gate_dff_init u_state (
      state,
      D,
      CLK,
      clear_n,
      set_n
  );
  not (QN, state);
endmodule
`endcelldefine

`celldefine
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;

  wire clear_n, set_n;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  tv_gate_dff_init u_state (
      Q,
      D,
      CLK,
      clear_n,
      set_n
  );
endmodule
`endcelldefine

`celldefine
module DFFLQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D, CLK;

  wire clear_n, set_n;
  wire clock_n;
  wire state;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  not (clock_n, CLK);
  tv_gate_dff_init u_state (
      state,
      D,
      clock_n,
      clear_n,
      set_n
  );
  not (QN, state);
endmodule
`endcelldefine

`celldefine
module DFFLQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D, CLK;

  wire clear_n, set_n;
  wire clock_n;
  wire state;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  not (clock_n, CLK);
  tv_gate_dff_init u_state (
      state,
      D,
      clock_n,
      clear_n,
      set_n
  );
  not (QN, state);
endmodule
`endcelldefine

`celldefine
module DFFLQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D, CLK;

  wire clear_n, set_n;
  wire clock_n;
  wire state;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  not (clock_n, CLK);
  tv_gate_dff_init u_state (
      state,
      D,
      clock_n,
      clear_n,
      set_n
  );
  not (QN, state);
endmodule
`endcelldefine

`celldefine
module DFFLQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;

  wire clear_n, set_n;
  wire clock_n;

  tv_gate_dff_start u_start (
      .clear_n(clear_n),
      .set_n  (set_n)
  );
  not (clock_n, CLK);
  tv_gate_dff_init u_state (
      Q,
      D,
      clock_n,
      clear_n,
      set_n
  );
endmodule
`endcelldefine
