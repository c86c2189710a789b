// Record order that the m45 proof of tv_wdec_drop relies on
module tv_wdec_drop_order (
    input logic clk,
    input logic rst_n,
    input logic record_push,
    input logic record_room,
    input logic record_first,
    input logic record_skip
);

  logic first_pushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_pushed <= 1'b0;
    else if (record_push && record_first) first_pushed <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_push_room : assert (!record_push || record_room);
      a_skip_after_first : assert (!(record_push && record_skip) || first_pushed);
    end
  end

endmodule

bind tv_wdec_drop tv_wdec_drop_order u_order (
    .clk         (clk),
    .rst_n       (rst_n),
    .record_push (record_push),
    .record_room (record_room),
    .record_first(record_first),
    .record_skip (record_skip)
);
