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
    head_valid,
    ahead_valid,
    head_weights,
    ahead_weights,
    head_first_item,
    layer_done,
    check_valid,
    check_err,
    loop_stream_done,
    loop_stream_err
);

  input wire clk;
  input wire rst_n;
  input wire head_valid;
  input wire ahead_valid;
  input wire head_weights;
  input wire ahead_weights;
  input wire head_first_item;
  input wire layer_done;
  input wire check_valid;
  input wire check_err;
  output reg loop_stream_done;
  output reg loop_stream_err;

  reg head_checked;
  reg head_check_err;
  reg head_reported;
  reg ahead_checked;
  reg ahead_check_err;
  reg ahead_reported;

  // A check belongs to the oldest convolution that has none yet
  wire check_head = check_valid && head_valid && head_weights && !head_checked;
  wire check_ahead = check_valid && !check_head;
  wire head_result = head_checked ? head_check_err : check_err;
  wire ahead_result = ahead_checked ? ahead_check_err : check_err;

  // The layer ahead waits for a report of the head layer made in an earlier
  // cycle, so at most one report goes out per cycle
  wire report_head = head_valid && !head_reported && (head_weights ? (head_checked || check_head) :
      head_first_item);
  wire report_ahead = ahead_valid && ahead_weights && head_reported && !ahead_reported &&
      (ahead_checked || check_ahead);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_checked    <= 1'b0;
      head_check_err  <= 1'b0;
      head_reported   <= 1'b0;
      ahead_checked   <= 1'b0;
      ahead_check_err <= 1'b0;
      ahead_reported  <= 1'b0;
    end else if (layer_done) begin
      head_checked    <= ahead_valid && (ahead_checked || check_ahead);
      head_check_err  <= ahead_result;
      head_reported   <= ahead_valid && (ahead_reported || report_ahead);
      ahead_checked   <= 1'b0;
      ahead_check_err <= 1'b0;
      ahead_reported  <= 1'b0;
    end else begin
      if (check_head) begin
        head_checked   <= 1'b1;
        head_check_err <= check_err;
      end
      if (report_head) begin
        head_reported <= 1'b1;
      end
      if (check_ahead) begin
        ahead_checked   <= 1'b1;
        ahead_check_err <= check_err;
      end
      if (report_ahead) begin
        ahead_reported <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_stream_done <= 1'b0;
      loop_stream_err  <= 1'b0;
    end else begin
      loop_stream_done <= report_head || report_ahead;
      loop_stream_err  <= report_head ? (head_weights && head_result) : (report_ahead && ahead_result);
    end
  end

endmodule
