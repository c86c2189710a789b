// Port stub of the ASAP7 fakeram7_64x256 macro, for lint of the synthesis build only
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

endmodule
