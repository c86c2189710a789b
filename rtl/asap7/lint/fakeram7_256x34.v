// Port stub of the ASAP7 fakeram7_256x34 macro, for lint of the synthesis build only
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

endmodule
