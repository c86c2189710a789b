// Last stage of the sparse decoder, in front of the weight FIFO.
// Each cycle brings up to two decoded weights, and each one whose input
// channel the pass mask marks dead (the filter's own channel for a depthwise
// layer) is dropped and counted here. The last live weight is held back until
// a later one or the end of the pass shows whether it closes its filter, and
// the weights before it go to the FIFO's two write ports in stream order.
module tv_wdec_drop (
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
  output reg push0_valid;
  output reg [TV_WDEC_E_W-1:0] push0_data;
  output reg push1_valid;
  output reg [TV_WDEC_E_W-1:0] push1_data;
  output wire busy;
  output wire report;
  output wire [TV_DROP_COUNT_W-1:0] report_count;

  // Drop test, on the channel the decoder already set to oc for depthwise
  wire decoded1 = hold_valid_step && hold_weight1;
  wire decoded2 = hold_valid_step && hold_weight2;
  wire drop1 = decoded1 && dead[hold_ic1];
  wire drop2 = decoded2 && dead[hold_ic2];
  wire live1 = decoded1 && !dead[hold_ic1];
  wire live2 = decoded2 && !dead[hold_ic2];

  // Dropped and placed weights of the pass. The counts clear at the pass's
  // last step rather than at the next restart, which may come in that cycle.
  reg [TV_DROP_COUNT_W-1:0] dropped;
  reg [TV_DROP_COUNT_W-1:0] placed;
  wire [TV_DROP_COUNT_W-1:0] dropped_now = dropped + {{(TV_DROP_COUNT_W - 1) {1'b0}}, drop1} +
      {{(TV_DROP_COUNT_W - 1) {1'b0}}, drop2};
  wire [TV_DROP_COUNT_W-1:0] placed_now = placed + {{(TV_DROP_COUNT_W - 1) {1'b0}}, decoded1} +
      {{(TV_DROP_COUNT_W - 1) {1'b0}}, decoded2};

  // An undecoded dead pass reports what the layer's first pass placed and
  // ends with that pass's error flag, which is what a decode would give.
  reg [TV_DROP_COUNT_W-1:0] layer_placed;
  reg layer_err;

  assign report = hold_valid_step && hold_end;
  assign report_count = pass_skip ? layer_placed : dropped_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped      <= {TV_DROP_COUNT_W{1'b0}};
      placed       <= {TV_DROP_COUNT_W{1'b0}};
      layer_placed <= {TV_DROP_COUNT_W{1'b0}};
      layer_err    <= 1'b0;
    end else if (report) begin
      dropped <= {TV_DROP_COUNT_W{1'b0}};
      placed  <= {TV_DROP_COUNT_W{1'b0}};
      if (pass_first) begin
        layer_placed <= placed_now;
        layer_err    <= hold_err;
      end
    end else begin
      dropped <= dropped_now;
      placed  <= placed_now;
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

  // Tags of each new live weight against the live weight before it
  wire first1 = !held || (held_oc != hold_oc1);
  wire [TV_EMPTY_W-1:0] gap1 = held ? {1'b0, hold_oc1 - held_oc - 1'b1} : {1'b0, hold_oc1};
  wire first2 = live1 ? (hold_oc1 != hold_oc2) : (!held || (held_oc != hold_oc2));
  wire [TV_EMPTY_W-1:0] gap2 = live1 ? {1'b0, hold_oc2 - hold_oc1 - 1'b1} :
      held ? {1'b0, hold_oc2 - held_oc - 1'b1} : {1'b0, hold_oc2};
  wire [TV_CH_IDX_W-1:0] after_held_oc = live1 ? hold_oc1 : hold_oc2;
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
      end else if (live2) begin
        held       <= 1'b1;
        held_value <= hold_value2;
        held_oc    <= hold_oc2;
        held_ic    <= hold_ic2;
        held_tap   <= hold_tap2;
        held_first <= first2;
        held_empty <= first2 ? gap2 : {TV_EMPTY_W{1'b0}};
      end else if (live1) begin
        held       <= 1'b1;
        held_value <= hold_value1;
        held_oc    <= hold_oc1;
        held_ic    <= hold_ic1;
        held_tap   <= hold_tap1;
        held_first <= first1;
        held_empty <= first1 ? gap1 : {TV_EMPTY_W{1'b0}};
      end
      flush <= hold_valid_step && hold_end;
      if (hold_valid_step && hold_end) begin
        flush_out_ch <= hold_out_ch;
        flush_err    <= pass_skip ? layer_err : hold_err;
      end
    end
  end

  // Held weight, or the end-of-pass entry that carries it
  reg [TV_WDEC_E_W-1:0] held_entry;

  always @(*) begin
    held_entry = {TV_WDEC_E_W{1'b0}};
    held_entry[TV_WDEC_E_WEIGHT] = held;
    held_entry[TV_WDEC_E_VALUE+:4] = held_value;
    held_entry[TV_WDEC_E_OC+:TV_CH_IDX_W] = held_oc;
    held_entry[TV_WDEC_E_IC+:TV_CH_IDX_W] = held_ic;
    held_entry[TV_WDEC_E_TAP+:TV_TAPS_W] = held_tap;
    held_entry[TV_WDEC_E_FIRST] = held_first;
    held_entry[TV_WDEC_E_LAST] = flush || (held_oc != after_held_oc);
    held_entry[TV_WDEC_E_EMPTY+:TV_EMPTY_W] = held_empty;
    held_entry[TV_WDEC_E_EOP] = flush;
    held_entry[TV_WDEC_E_EOP_EMPTY+:TV_EMPTY_W] = trailing;
    held_entry[TV_WDEC_E_ERR] = flush && flush_err;
  end

  // First new weight, pushed when the second one is live too
  reg [TV_WDEC_E_W-1:0] first_entry;

  always @(*) begin
    first_entry = {TV_WDEC_E_W{1'b0}};
    first_entry[TV_WDEC_E_WEIGHT] = 1'b1;
    first_entry[TV_WDEC_E_VALUE+:4] = hold_value1;
    first_entry[TV_WDEC_E_OC+:TV_CH_IDX_W] = hold_oc1;
    first_entry[TV_WDEC_E_IC+:TV_CH_IDX_W] = hold_ic1;
    first_entry[TV_WDEC_E_TAP+:TV_TAPS_W] = hold_tap1;
    first_entry[TV_WDEC_E_FIRST] = first1;
    first_entry[TV_WDEC_E_LAST] = hold_oc1 != hold_oc2;
    first_entry[TV_WDEC_E_EMPTY+:TV_EMPTY_W] = first1 ? gap1 : {TV_EMPTY_W{1'b0}};
  end

  // Write ports, the older entry on port 0
  wire push_held = flush || (held && (live1 || live2));
  wire push_first = live1 && live2;

  always @(*) begin
    push0_valid = push_held || push_first;
    push0_data  = push_held ? held_entry : first_entry;
    push1_valid = push_held && push_first;
    push1_data  = first_entry;
  end

  assign busy = held || flush;

endmodule
