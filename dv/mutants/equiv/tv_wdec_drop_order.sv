// Report order that the m45 proof of tv_wdec_drop relies on
module tv_wdec_drop_order (
    input logic clk,
    input logic rst_n,
    input logic pass_first,
    input logic pass_skip,
    input logic hold_valid_step,
    input logic hold_end
);

  logic first_reported;
  wire  report = hold_valid_step && hold_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_reported <= 1'b0;
    else if (report && pass_first) first_reported <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) a_skip_after_first : assert (!(report && pass_skip) || first_reported);
  end

endmodule

bind tv_wdec_drop tv_wdec_drop_order u_order (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_first     (pass_first),
    .pass_skip      (pass_skip),
    .hold_valid_step(hold_valid_step),
    .hold_end       (hold_end)
);
