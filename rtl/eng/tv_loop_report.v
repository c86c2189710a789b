// Stream reports of tv_loop, one per accepted layer and in layer order.
// tv_wdec checks a convolution's stream when it has decoded the layer's first
// pass, which can happen while the layer still waits behind the head layer of
// the term stream. We keep that result with the layer and report it as soon as
// every layer before it has reported, so tv_sched can hand over the next
// layer while the column still works on this one. The other kinds report a
// clean stream with the first item of their term stream.
module tv_loop_report (
    clk,
    rst_n,
    slot_valid,
    slot_weights,
    head_first_item,
    layer_done,
    check_valid,
    check_err,
    loop_stream_done,
    loop_stream_err
);

  `include "tv_defs.vh"
  `include "tv_loop_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TV_LOOP_SLOTS-1:0] slot_valid;
  input wire [TV_LOOP_SLOTS-1:0] slot_weights;
  input wire head_first_item;
  input wire layer_done;
  input wire check_valid;
  input wire check_err;
  output reg loop_stream_done;
  output reg loop_stream_err;

  reg [TV_LOOP_SLOTS-1:0] checked;
  reg [TV_LOOP_SLOTS-1:0] check_errs;
  reg [TV_LOOP_SLOTS-1:0] reported;

  // A check belongs to the oldest convolution that has none yet
  wire [TV_LOOP_SLOTS-1:0] wants_check = slot_valid & slot_weights & ~checked;
  wire [TV_LOOP_SLOTS-1:0] oldest_check = wants_check & (~wants_check + 1'b1);
  wire [TV_LOOP_SLOTS-1:0] check_now = check_valid ? oldest_check : {TV_LOOP_SLOTS{1'b0}};
  wire [TV_LOOP_SLOTS-1:0] results = (checked & check_errs) | (check_now & {TV_LOOP_SLOTS{check_err}});

  // A layer behind the head waits for a report of the layer before it made
  // in an earlier cycle, so at most one report goes out per cycle
  wire [TV_LOOP_SLOTS-1:0] report_now;

  assign report_now[0] = slot_valid[0] && !reported[0] && (slot_weights[0] ? (checked[0] || check_now[0]) :
      head_first_item);

  genvar slot;

  generate
    for (slot = 1; slot < TV_LOOP_SLOTS; slot = slot + 1) begin : g_report
      assign report_now[slot] = slot_valid[slot] && slot_weights[slot] && reported[slot-1] &&
          !reported[slot] && (checked[slot] || check_now[slot]);
    end
  endgenerate

  wire [TV_LOOP_SLOTS-1:0] checked_next = checked | check_now;
  wire [TV_LOOP_SLOTS-1:0] reported_next = reported | report_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked    <= {TV_LOOP_SLOTS{1'b0}};
      check_errs <= {TV_LOOP_SLOTS{1'b0}};
      reported   <= {TV_LOOP_SLOTS{1'b0}};
    end else if (layer_done) begin
      checked    <= (checked_next & slot_valid) >> 1;
      check_errs <= results >> 1;
      reported   <= (reported_next & slot_valid) >> 1;
    end else begin
      checked    <= checked_next;
      check_errs <= results;
      reported   <= reported_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_stream_done <= 1'b0;
      loop_stream_err  <= 1'b0;
    end else begin
      loop_stream_done <= |report_now;
      loop_stream_err  <= |(report_now & slot_weights & results);
    end
  end

endmodule
