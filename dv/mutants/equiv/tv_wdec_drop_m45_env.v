// tv_wdec_drop behind a decoder that pushes a first pass's record before any dead pass's
module tv_wdec_drop_m45_env (
    clk,
    rst_n,
    record_push,
    record_dead,
    record_late,
    record_out_ch,
    record_first,
    record_skip,
    record_room,
    record_late_any,
    record_empty,
    mask_valid,
    mask_final,
    mask_dead,
    head0_valid,
    head0_data,
    head1_valid,
    head1_data,
    take,
    fifo_level,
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
  input wire record_push;
  input wire [TV_CH_MAX-1:0] record_dead;
  input wire record_late;
  input wire [TV_CH_W-1:0] record_out_ch;
  input wire record_first;
  input wire record_skip;
  output wire record_room;
  output wire record_late_any;
  output wire record_empty;
  input wire mask_valid;
  input wire mask_final;
  input wire [TV_CH_MAX-1:0] mask_dead;
  input wire head0_valid;
  input wire [TV_WDEC_S_W-1:0] head0_data;
  input wire head1_valid;
  input wire [TV_WDEC_S_W-1:0] head1_data;
  output wire [1:0] take;
  input wire [TV_WDEC_TFIFO_ADDR_W:0] fifo_level;
  output wire push0_valid;
  output wire [TV_WDEC_E_W-1:0] push0_data;
  output wire push1_valid;
  output wire [TV_WDEC_E_W-1:0] push1_data;
  output wire busy;
  output wire report;
  output wire [TV_DROP_COUNT_W-1:0] report_count;

  // tv_loop opens every layer with a first pass, and tv_wdec pushes the
  // records in pass order, only with room for them, and queues no step
  // without its pass's record. So the record of an undecoded dead pass
  // always sits behind a first pass's record, which reports and writes
  // layer_placed first. We hold those three rules and leave every other
  // input free.
  reg  first_pushed;
  wire push = record_push && record_room;
  wire skip = record_skip && first_pushed;
  wire steps = !record_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pushed <= 1'b0;
    end else if (push && record_first) begin
      first_pushed <= 1'b1;
    end
  end

  tv_wdec_drop u_tv_wdec_drop (
      .clk(clk),
      .rst_n(rst_n),
      .record_push(push),
      .record_dead(record_dead),
      .record_late(record_late),
      .record_out_ch(record_out_ch),
      .record_first(record_first),
      .record_skip(skip),
      .record_room(record_room),
      .record_late_any(record_late_any),
      .record_empty(record_empty),
      .mask_valid(mask_valid),
      .mask_final(mask_final),
      .mask_dead(mask_dead),
      .head0_valid(head0_valid && steps),
      .head0_data(head0_data),
      .head1_valid(head1_valid && steps),
      .head1_data(head1_data),
      .take(take),
      .fifo_level(fifo_level),
      .push0_valid(push0_valid),
      .push0_data(push0_data),
      .push1_valid(push1_valid),
      .push1_data(push1_data),
      .busy(busy),
      .report(report),
      .report_count(report_count)
  );

endmodule
