// Port stub of the ASAP7 integrated clock gate cell, for lint of the synthesis build only
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);

endmodule
