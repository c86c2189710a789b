// Drop stage of the sparse decoder, between the step queue and the weight FIFO.
// Each cycle looks at the two oldest queued steps. A step whose weights are all
// dead goes in one cycle together with the step behind it, so a run of dead
// weights drains up to twice as fast as the decoder makes steps. Live weights
// go to the FIFO in stream order, and the last one is held back until a later
// one or the end of the pass shows whether it closes its filter. Each pass in
// the queue has a record with its mask, and while a late pass still waits for
// its final mask, a step with a weight whose channel may still turn out dead,
// or with the pass's end, waits at the head of the queue.
module tv_wdec_drop (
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
  output reg push0_valid;
  output reg [TV_WDEC_E_W-1:0] push0_data;
  output reg push1_valid;
  output reg [TV_WDEC_E_W-1:0] push1_data;
  output wire busy;
  output wire report;
  output wire [TV_DROP_COUNT_W-1:0] report_count;

  localparam integer LEVEL_STEP = TV_WDEC_TFIFO_DEPTH - 2;
  localparam integer LEVEL_END = TV_WDEC_TFIFO_DEPTH - 3;

  // Pass records, oldest at the head
  reg [TV_CH_MAX-1:0] rec_dead[0:TV_WDEC_RECORDS-1];
  reg [TV_WDEC_RECORDS-1:0] rec_late;
  reg [TV_CH_W-1:0] rec_out_ch[0:TV_WDEC_RECORDS-1];
  reg [TV_WDEC_RECORDS-1:0] rec_first;
  reg [TV_WDEC_RECORDS-1:0] rec_skip;
  reg [TV_WDEC_REC_W-1:0] rec_head;
  reg [TV_WDEC_REC_W:0] rec_count;
  wire [TV_WDEC_REC_W-1:0] rec_tail = rec_head + rec_count[TV_WDEC_REC_W-1:0];
  wire [TV_WDEC_REC_W-1:0] rec_next = rec_head + 1'b1;

  assign record_room  = rec_count != TV_WDEC_RECORDS[TV_WDEC_REC_W:0];
  assign record_empty = rec_count == {(TV_WDEC_REC_W + 1) {1'b0}};

  // A late mask goes to the oldest record that still owes one
  reg owed_found;
  reg [TV_WDEC_REC_W-1:0] owed_index;
  reg [TV_WDEC_REC_W-1:0] owed_probe;
  integer age;

  always @(*) begin
    owed_found = 1'b0;
    owed_index = rec_head;
    for (age = 0; age < TV_WDEC_RECORDS; age = age + 1) begin
      owed_probe = rec_head + age[TV_WDEC_REC_W-1:0];
      if (!owed_found && (age[TV_WDEC_REC_W:0] < rec_count) && rec_late[owed_probe]) begin
        owed_found = 1'b1;
        owed_index = owed_probe;
      end
    end
  end

  assign record_late_any = owed_found;
  wire mask_to_record = mask_valid && owed_found;

  wire [TV_CH_MAX-1:0] dead = rec_dead[rec_head];
  wire late = rec_late[rec_head];
  wire [TV_CH_W-1:0] pass_out_ch = rec_out_ch[rec_head];
  wire pass_first = rec_first[rec_head];
  wire pass_skip = rec_skip[rec_head];

  // Head steps
  wire weight1_0 = head0_data[TV_WDEC_S_WEIGHT1];
  wire weight2_0 = head0_data[TV_WDEC_S_WEIGHT2];
  wire end_0 = head0_data[TV_WDEC_S_END];
  wire [TV_CH_IDX_W-1:0] ic1_0 = head0_data[TV_WDEC_S_IC1+:TV_CH_IDX_W];
  wire [TV_CH_IDX_W-1:0] ic2_0 = head0_data[TV_WDEC_S_IC2+:TV_CH_IDX_W];
  wire weight1_1 = head1_data[TV_WDEC_S_WEIGHT1];
  wire weight2_1 = head1_data[TV_WDEC_S_WEIGHT2];
  wire end_1 = head1_data[TV_WDEC_S_END];
  wire [TV_CH_IDX_W-1:0] ic1_1 = head1_data[TV_WDEC_S_IC1+:TV_CH_IDX_W];
  wire [TV_CH_IDX_W-1:0] ic2_1 = head1_data[TV_WDEC_S_IC2+:TV_CH_IDX_W];

  // Drop test, on the channel the decoder already set to oc for depthwise
  wire drop1_0 = weight1_0 && dead[ic1_0];
  wire drop2_0 = weight2_0 && dead[ic2_0];
  wire live1_0 = weight1_0 && !dead[ic1_0];
  wire live2_0 = weight2_0 && !dead[ic2_0];
  wire drop1_1 = weight1_1 && dead[ic1_1];
  wire drop2_1 = weight2_1 && dead[ic2_1];
  wire live1_1 = weight1_1 && !dead[ic1_1];
  wire live2_1 = weight2_1 && !dead[ic2_1];

  // A set bit of a mask that is not final may still clear
  wire unsure_0 = late && (drop1_0 || drop2_0 || end_0);
  wire unsure_1 = late && (drop1_1 || drop2_1 || end_1);
  wire void_0 = !unsure_0 && !live1_0 && !live2_0 && !end_0;
  wire void_1 = !unsure_1 && !live1_1 && !live2_1 && !end_1;

  // A step with live weights may push two entries, and a pass end one more
  // in the flush cycle that follows
  reg flush;
  wire ready_0 = !unsure_0 && (fifo_level <= (end_0 ? LEVEL_END[TV_WDEC_TFIFO_ADDR_W:0] :
      LEVEL_STEP[TV_WDEC_TFIFO_ADDR_W:0]));
  wire ready_1 = !unsure_1 && (fifo_level <= (end_1 ? LEVEL_END[TV_WDEC_TFIFO_ADDR_W:0] :
      LEVEL_STEP[TV_WDEC_TFIFO_ADDR_W:0]));
  wire take0 = head0_valid && !flush && (void_0 || ready_0);
  wire take1 = take0 && void_0 && head1_valid && (void_1 || ready_1);

  assign take = {1'b0, take0} + {1'b0, take1};

  // The step whose live weights and end this cycle handles
  wire [TV_WDEC_S_W-1:0] step = take1 ? head1_data : head0_data;
  wire step_end = take0 && step[TV_WDEC_S_END];
  wire step_err = step[TV_WDEC_S_ERR];
  wire live1 = take0 && (take1 ? live1_1 : live1_0);
  wire live2 = take0 && (take1 ? live2_1 : live2_0);
  wire [3:0] step_value1 = step[TV_WDEC_S_VALUE1+:4];
  wire [3:0] step_value2 = step[TV_WDEC_S_VALUE2+:4];
  wire [TV_CH_IDX_W-1:0] step_oc1 = step[TV_WDEC_S_OC1+:TV_CH_IDX_W];
  wire [TV_CH_IDX_W-1:0] step_oc2 = step[TV_WDEC_S_OC2+:TV_CH_IDX_W];
  wire [TV_CH_IDX_W-1:0] step_ic1 = step[TV_WDEC_S_IC1+:TV_CH_IDX_W];
  wire [TV_CH_IDX_W-1:0] step_ic2 = step[TV_WDEC_S_IC2+:TV_CH_IDX_W];
  wire [TV_TAPS_W-1:0] step_tap1 = step[TV_WDEC_S_TAP1+:TV_TAPS_W];
  wire [TV_TAPS_W-1:0] step_tap2 = step[TV_WDEC_S_TAP2+:TV_TAPS_W];

  // Dropped and placed weights of the pass
  wire [2:0] dropped_step = {2'b00, take0 && drop1_0} + {2'b00, take0 && drop2_0} +
      {2'b00, take1 && drop1_1} + {2'b00, take1 && drop2_1};
  wire [2:0] placed_step = {2'b00, take0 && weight1_0} + {2'b00, take0 && weight2_0} +
      {2'b00, take1 && weight1_1} + {2'b00, take1 && weight2_1};
  reg [TV_DROP_COUNT_W-1:0] dropped;
  reg [TV_DROP_COUNT_W-1:0] placed;
  wire [TV_DROP_COUNT_W-1:0] dropped_now = dropped + {{(TV_DROP_COUNT_W - 3) {1'b0}}, dropped_step};
  wire [TV_DROP_COUNT_W-1:0] placed_now = placed + {{(TV_DROP_COUNT_W - 3) {1'b0}}, placed_step};

  // An undecoded dead pass reports what the layer's first pass placed and
  // ends with that pass's error flag, which is what a decode would give.
  reg [TV_DROP_COUNT_W-1:0] layer_placed;
  reg layer_err;

  assign report = step_end;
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
        layer_err    <= step_err;
      end
    end else begin
      dropped <= dropped_now;
      placed  <= placed_now;
    end
  end

  // Records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_head  <= {TV_WDEC_REC_W{1'b0}};
      rec_count <= {(TV_WDEC_REC_W + 1) {1'b0}};
      rec_late  <= {TV_WDEC_RECORDS{1'b0}};
      rec_first <= {TV_WDEC_RECORDS{1'b0}};
      rec_skip  <= {TV_WDEC_RECORDS{1'b0}};
    end else begin
      if (report) begin
        rec_head <= rec_next;
      end
      rec_count <= rec_count + {{TV_WDEC_REC_W{1'b0}}, record_push} - {{TV_WDEC_REC_W{1'b0}}, report};
      if (mask_to_record) begin
        rec_late[owed_index] <= !mask_final;
      end
      if (record_push) begin
        rec_late[rec_tail]  <= record_late;
        rec_first[rec_tail] <= record_first;
        rec_skip[rec_tail]  <= record_skip;
      end
    end
  end

  // Record masks and sizes, without reset because the count says which hold a pass
  always @(posedge clk) begin
    if (mask_to_record) begin
      rec_dead[owed_index] <= mask_dead;
    end
    if (record_push) begin
      rec_dead[rec_tail]   <= record_dead;
      rec_out_ch[rec_tail] <= record_out_ch;
    end
  end

  // Held live weight
  reg held;
  reg [3:0] held_value;
  reg [TV_CH_IDX_W-1:0] held_oc;
  reg [TV_CH_IDX_W-1:0] held_ic;
  reg [TV_TAPS_W-1:0] held_tap;
  reg held_first;
  reg [TV_EMPTY_W-1:0] held_empty;
  reg [TV_CH_W-1:0] flush_out_ch;
  reg flush_err;

  // Tags of each new live weight against the live weight before it
  wire first1 = !held || (held_oc != step_oc1);
  wire [TV_EMPTY_W-1:0] gap1 = held ? {1'b0, step_oc1 - held_oc - 1'b1} : {1'b0, step_oc1};
  wire first2 = live1 ? (step_oc1 != step_oc2) : (!held || (held_oc != step_oc2));
  wire [TV_EMPTY_W-1:0] gap2 = live1 ? {1'b0, step_oc2 - step_oc1 - 1'b1} :
      held ? {1'b0, step_oc2 - held_oc - 1'b1} : {1'b0, step_oc2};
  wire [TV_CH_IDX_W-1:0] after_held_oc = live1 ? step_oc1 : step_oc2;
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
        held_value <= step_value2;
        held_oc    <= step_oc2;
        held_ic    <= step_ic2;
        held_tap   <= step_tap2;
        held_first <= first2;
        held_empty <= first2 ? gap2 : {TV_EMPTY_W{1'b0}};
      end else if (live1) begin
        held       <= 1'b1;
        held_value <= step_value1;
        held_oc    <= step_oc1;
        held_ic    <= step_ic1;
        held_tap   <= step_tap1;
        held_first <= first1;
        held_empty <= first1 ? gap1 : {TV_EMPTY_W{1'b0}};
      end
      flush <= step_end;
      if (step_end) begin
        flush_out_ch <= pass_out_ch;
        flush_err    <= pass_skip ? layer_err : step_err;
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
    first_entry[TV_WDEC_E_VALUE+:4] = step_value1;
    first_entry[TV_WDEC_E_OC+:TV_CH_IDX_W] = step_oc1;
    first_entry[TV_WDEC_E_IC+:TV_CH_IDX_W] = step_ic1;
    first_entry[TV_WDEC_E_TAP+:TV_TAPS_W] = step_tap1;
    first_entry[TV_WDEC_E_FIRST] = first1;
    first_entry[TV_WDEC_E_LAST] = step_oc1 != step_oc2;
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
