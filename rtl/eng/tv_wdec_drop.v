// Last stage of the sparse decoder, in front of the weight FIFO.
// Each decoded weight whose input channel the pass mask marks dead (the
// filter's own channel for a depthwise layer) is dropped and counted here.
// One live weight is held back until the next live weight or the end of the
// pass shows whether it is the last of its filter, so first, last and the
// empty filter counts follow the live weights only.
module tv_wdec_drop (
    clk,
    rst_n,
    dead,
    hold_valid_step,
    hold_weight,
    hold_end,
    hold_err,
    hold_value,
    hold_oc,
    hold_ic,
    hold_tap,
    hold_out_ch,
    push_valid,
    push_data,
    busy,
    report,
    report_count
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TV_CH_MAX-1:0] dead;
  input wire hold_valid_step;
  input wire hold_weight;
  input wire hold_end;
  input wire hold_err;
  input wire [3:0] hold_value;
  input wire [TV_CH_IDX_W-1:0] hold_oc;
  input wire [TV_CH_IDX_W-1:0] hold_ic;
  input wire [TV_TAPS_W-1:0] hold_tap;
  input wire [TV_CH_W-1:0] hold_out_ch;
  output reg push_valid;
  output reg [TV_WDEC_E_W-1:0] push_data;
  output wire busy;
  output wire report;
  output wire [TV_DROP_COUNT_W-1:0] report_count;

  // Drop test, on the channel the decoder already set to oc for depthwise
  wire decoded = hold_valid_step && hold_weight;
  wire drop = decoded && dead[hold_ic];
  wire take_weight = decoded && !dead[hold_ic];

  // Dropped weights of the pass. The count clears at the pass's last step
  // rather than at the next restart, which may come in that same cycle.
  reg [TV_DROP_COUNT_W-1:0] dropped;

  assign report = hold_valid_step && hold_end;
  assign report_count = dropped + {{(TV_DROP_COUNT_W - 1) {1'b0}}, drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped <= {TV_DROP_COUNT_W{1'b0}};
    end else if (report) begin
      dropped <= {TV_DROP_COUNT_W{1'b0}};
    end else if (drop) begin
      dropped <= dropped + 1'b1;
    end
  end

  // Held live weight
  reg held;
  reg flush;
  reg [3:0] held_value;
  reg [TV_CH_IDX_W-1:0] held_oc;
  reg [TV_CH_IDX_W-1:0] held_ic;
  reg [TV_TAPS_W-1:0] held_tap;
  reg held_first;
  reg [TV_EMPTY_W-1:0] held_empty;
  reg [TV_CH_W-1:0] flush_out_ch;
  reg flush_err;

  wire new_filter = !held || (held_oc != hold_oc);
  wire [TV_EMPTY_W-1:0] gap = held ? {1'b0, hold_oc - held_oc - 1'b1} : {1'b0, hold_oc};
  wire [TV_EMPTY_W-1:0] trailing = held ? flush_out_ch - {1'b0, held_oc} - 1'b1 : flush_out_ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held         <= 1'b0;
      held_value   <= 4'd0;
      held_oc      <= {TV_CH_IDX_W{1'b0}};
      held_ic      <= {TV_CH_IDX_W{1'b0}};
      held_tap     <= {TV_TAPS_W{1'b0}};
      held_first   <= 1'b0;
      held_empty   <= {TV_EMPTY_W{1'b0}};
      flush        <= 1'b0;
      flush_out_ch <= {TV_CH_W{1'b0}};
      flush_err    <= 1'b0;
    end else begin
      if (flush) begin
        held <= 1'b0;
      end else if (take_weight) begin
        held       <= 1'b1;
        held_value <= hold_value;
        held_oc    <= hold_oc;
        held_ic    <= hold_ic;
        held_tap   <= hold_tap;
        held_first <= new_filter;
        held_empty <= new_filter ? gap : {TV_EMPTY_W{1'b0}};
      end
      flush <= hold_valid_step && hold_end;
      if (hold_valid_step && hold_end) begin
        flush_out_ch <= hold_out_ch;
        flush_err    <= hold_err;
      end
    end
  end

  always @(*) begin
    push_valid = flush || (take_weight && held);
    push_data = {TV_WDEC_E_W{1'b0}};
    push_data[TV_WDEC_E_WEIGHT] = held;
    push_data[TV_WDEC_E_VALUE+:4] = held_value;
    push_data[TV_WDEC_E_OC+:TV_CH_IDX_W] = held_oc;
    push_data[TV_WDEC_E_IC+:TV_CH_IDX_W] = held_ic;
    push_data[TV_WDEC_E_TAP+:TV_TAPS_W] = held_tap;
    push_data[TV_WDEC_E_FIRST] = held_first;
    push_data[TV_WDEC_E_LAST] = flush || (held_oc != hold_oc);
    push_data[TV_WDEC_E_EMPTY+:TV_EMPTY_W] = held_empty;
    push_data[TV_WDEC_E_EOP] = flush;
    push_data[TV_WDEC_E_EOP_EMPTY+:TV_EMPTY_W] = trailing;
    push_data[TV_WDEC_E_ERR] = flush && flush_err;
  end

  assign busy = held || flush;

endmodule
