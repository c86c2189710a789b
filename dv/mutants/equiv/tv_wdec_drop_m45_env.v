// tv_wdec_drop behind a decoder that reports a first pass before any dead pass
module tv_wdec_drop_m45_env (
    clk,
    rst_n,
    dead,
    pass_first,
    pass_skip,
    hold_valid_step,
    hold_weight1,
    hold_weight2,
    hold_end,
    hold_err,
    hold_value1,
    hold_value2,
    hold_oc1,
    hold_oc2,
    hold_ic1,
    hold_ic2,
    hold_tap1,
    hold_tap2,
    hold_out_ch,
    push0_valid,
    push0_data,
    push1_valid,
    push1_data,
    busy,
    report,
    report_count
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TV_CH_MAX-1:0] dead;
  input wire pass_first;
  input wire pass_skip;
  input wire hold_valid_step;
  input wire hold_weight1;
  input wire hold_weight2;
  input wire hold_end;
  input wire hold_err;
  input wire [3:0] hold_value1;
  input wire [3:0] hold_value2;
  input wire [TV_CH_IDX_W-1:0] hold_oc1;
  input wire [TV_CH_IDX_W-1:0] hold_oc2;
  input wire [TV_CH_IDX_W-1:0] hold_ic1;
  input wire [TV_CH_IDX_W-1:0] hold_ic2;
  input wire [TV_TAPS_W-1:0] hold_tap1;
  input wire [TV_TAPS_W-1:0] hold_tap2;
  input wire [TV_CH_W-1:0] hold_out_ch;
  output wire push0_valid;
  output wire [TV_WDEC_E_W-1:0] push0_data;
  output wire push1_valid;
  output wire [TV_WDEC_E_W-1:0] push1_data;
  output wire busy;
  output wire report;
  output wire [TV_DROP_COUNT_W-1:0] report_count;

  // tv_loop opens every layer with a first pass, tv_wdec always decodes a
  // first pass and reports passes in order, and reset clears both units. So
  // an undecoded dead pass never reports before a first pass has since reset.
  // We clear pass_skip until then and leave every other input free. The
  // clear holds at every cycle before that report, not only at reports:
  // outside a report pass_skip reaches only the combinational report_count,
  // which tv_wdec samples only on a report, so no cycle that tv_wdec can see
  // is constrained further.
  reg  first_reported;
  wire skip = pass_skip && first_reported;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_reported <= 1'b0;
    end else if (hold_valid_step && hold_end && pass_first) begin
      first_reported <= 1'b1;
    end
  end

  tv_wdec_drop u_tv_wdec_drop (
      .clk(clk),
      .rst_n(rst_n),
      .dead(dead),
      .pass_first(pass_first),
      .pass_skip(skip),
      .hold_valid_step(hold_valid_step),
      .hold_weight1(hold_weight1),
      .hold_weight2(hold_weight2),
      .hold_end(hold_end),
      .hold_err(hold_err),
      .hold_value1(hold_value1),
      .hold_value2(hold_value2),
      .hold_oc1(hold_oc1),
      .hold_oc2(hold_oc2),
      .hold_ic1(hold_ic1),
      .hold_ic2(hold_ic2),
      .hold_tap1(hold_tap1),
      .hold_tap2(hold_tap2),
      .hold_out_ch(hold_out_ch),
      .push0_valid(push0_valid),
      .push0_data(push0_data),
      .push1_valid(push1_valid),
      .push1_data(push1_data),
      .busy(busy),
      .report(report),
      .report_count(report_count)
  );

endmodule
