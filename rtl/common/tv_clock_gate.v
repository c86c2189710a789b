// Clock gate wrapper.
// Synthesis with TV_ASAP7_MACROS uses the library's integrated clock gate.
// The behavioural version latches the enable while the clock is low, as the
// cell does, so the gated clock never glitches.
module tv_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_en,
    output wire gclk
);

`ifdef TV_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg enable_latched;

  always @(clk or enable or test_en) begin
    if (!clk) begin
      enable_latched = enable | test_en;
    end
  end

  assign gclk = clk & enable_latched;
`endif

endmodule
