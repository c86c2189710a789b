// Formal harness for the drop stage of tv_wdec
module tv_wdec_drop_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         record_push,
    input logic [255:0] record_dead,
    input logic         record_late,
    input logic [  8:0] record_out_ch,
    input logic         record_first,
    input logic         record_skip,
    input logic         mask_valid,
    input logic         mask_final,
    input logic [255:0] mask_dead,
    input logic         head0_valid,
    input logic [ 53:0] head0_data,
    input logic         head1_valid,
    input logic [ 53:0] head1_data,
    input logic [  4:0] fifo_level
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  logic record_room;
  logic record_late_any;
  logic record_empty;
  logic [1:0] take;
  logic push0_valid;
  logic [TV_WDEC_E_W-1:0] push0_data;
  logic push1_valid;
  logic [TV_WDEC_E_W-1:0] push1_data;
  logic busy;
  logic report;
  logic [TV_DROP_COUNT_W-1:0] report_count;

  tv_wdec_drop dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .record_push    (record_push),
      .record_dead    (record_dead),
      .record_late    (record_late),
      .record_out_ch  (record_out_ch),
      .record_first   (record_first),
      .record_skip    (record_skip),
      .record_room    (record_room),
      .record_late_any(record_late_any),
      .record_empty   (record_empty),
      .mask_valid     (mask_valid),
      .mask_final     (mask_final),
      .mask_dead      (mask_dead),
      .head0_valid    (head0_valid),
      .head0_data     (head0_data),
      .head1_valid    (head1_valid),
      .head1_data     (head1_data),
      .take           (take),
      .fifo_level     (fifo_level),
      .push0_valid    (push0_valid),
      .push0_data     (push0_data),
      .push1_valid    (push1_valid),
      .push1_data     (push1_data),
      .busy           (busy),
      .report         (report),
      .report_count   (report_count)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Tokens of the delivered stream, a weight or an end-of-pass. The empty
  // count of a weight is kept on first weights only.
  localparam integer T_EOP = 0;
  localparam integer T_ERR = 1;
  localparam integer T_FIRST = 2;
  localparam integer T_VALUE = 3;
  localparam integer T_TAP = 7;
  localparam integer T_IC = 12;
  localparam integer T_OC = 20;
  localparam integer T_EMPTY = 28;
  localparam integer T_W = 37;

  // Reference queue and the longest token sequence of one cycle
  localparam integer QUEUE = 3;
  localparam integer SEQ = 6;

  function automatic logic [T_W-1:0] weight_token(input logic [3:0] value, input logic [7:0] oc,
                                                 input logic [7:0] ic, input logic [4:0] tap,
                                                 input logic first, input logic [8:0] empty);
    logic [T_W-1:0] token;
    token = '0;
    token[T_VALUE+:4] = value;
    token[T_OC+:8] = oc;
    token[T_IC+:8] = ic;
    token[T_TAP+:5] = tap;
    token[T_FIRST] = first;
    token[T_EMPTY+:9] = first ? empty : 9'd0;
    return token;
  endfunction

  function automatic logic [T_W-1:0] eop_token(input logic [8:0] empty, input logic err);
    logic [T_W-1:0] token;
    token = '0;
    token[T_EOP] = 1'b1;
    token[T_ERR] = err;
    token[T_EMPTY+:9] = empty;
    return token;
  endfunction

  // Reference records, oldest first
  localparam integer RECORDS = TV_WDEC_RECORDS;
  logic [RECORDS-1:0][255:0] ref_dead;
  logic [RECORDS-1:0][  8:0] ref_out_ch;
  logic [RECORDS-1:0] ref_late, ref_first, ref_skip;
  logic [2:0] ref_count;

  // Records held, those that owe a late mask, and the oldest of them
  logic [RECORDS-1:0] ref_held;
  logic [RECORDS-1:0] ref_owing;
  logic [RECORDS-1:0] ref_oldest;
  logic [1:0] owed_age;
  logic [255:0] owed_dead;
  logic [2:0] owing_count;

  always @(*) begin
    for (int i = 0; i < RECORDS; i++) ref_held[i] = i < ref_count;
    ref_owing = ref_held & ref_late;
    ref_oldest = ref_owing & ~(ref_owing - 1'b1);
    owed_age = '0;
    owed_dead = '0;
    owing_count = '0;
    for (int i = 0; i < RECORDS; i++) begin
      if (ref_oldest[i]) begin
        owed_age  = 2'(i);
        owed_dead = ref_dead[i];
      end
      owing_count = owing_count + {2'd0, ref_owing[i]};
    end
  end

  wire owed_found = ref_owing != '0;
  wire head_late = ref_owing[0];
  wire [255:0] dead = ref_dead[0];
  wire late = head_late;
  wire [8:0] out_ch = ref_out_ch[0];
  wire pass_first = ref_first[0];
  wire pass_skip = ref_skip[0];

  // Head steps by the drop rules
  wire w1_0 = head0_data[TV_WDEC_S_WEIGHT1];
  wire w2_0 = head0_data[TV_WDEC_S_WEIGHT2];
  wire end_0 = head0_data[TV_WDEC_S_END];
  wire [7:0] ic1_0 = head0_data[TV_WDEC_S_IC1+:8];
  wire [7:0] ic2_0 = head0_data[TV_WDEC_S_IC2+:8];
  wire [7:0] oc1_0 = head0_data[TV_WDEC_S_OC1+:8];
  wire [7:0] oc2_0 = head0_data[TV_WDEC_S_OC2+:8];
  wire w1_1 = head1_data[TV_WDEC_S_WEIGHT1];
  wire w2_1 = head1_data[TV_WDEC_S_WEIGHT2];
  wire end_1 = head1_data[TV_WDEC_S_END];
  wire [7:0] ic1_1 = head1_data[TV_WDEC_S_IC1+:8];
  wire [7:0] ic2_1 = head1_data[TV_WDEC_S_IC2+:8];
  wire [7:0] oc1_1 = head1_data[TV_WDEC_S_OC1+:8];
  wire [7:0] oc2_1 = head1_data[TV_WDEC_S_OC2+:8];

  wire drop1_0 = w1_0 && dead[ic1_0];
  wire drop2_0 = w2_0 && dead[ic2_0];
  wire drop1_1 = w1_1 && dead[ic1_1];
  wire drop2_1 = w2_1 && dead[ic2_1];
  wire unsure0 = late && (drop1_0 || drop2_0 || end_0);
  wire unsure1 = late && (drop1_1 || drop2_1 || end_1);
  wire void0 = !unsure0 && !(w1_0 && !dead[ic1_0]) && !(w2_0 && !dead[ic2_0]) && !end_0;
  wire void1 = !unsure1 && !(w1_1 && !dead[ic1_1]) && !(w2_1 && !dead[ic2_1]) && !end_1;
  wire room0 = {1'b0, fifo_level} <= (end_0 ? 6'd13 : 6'd14);
  wire room1 = {1'b0, fifo_level} <= (end_1 ? 6'd13 : 6'd14);

  logic after_end;
  wire took0 = take != 2'd0;
  wire took1 = take == 2'd2;

  // The step that delivers this cycle's live weights and end
  wire [53:0] step = took1 ? head1_data : head0_data;
  wire step_end = took0 && step[TV_WDEC_S_END];
  wire step_err = step[TV_WDEC_S_ERR];
  wire [3:0] value1 = step[TV_WDEC_S_VALUE1+:4];
  wire [3:0] value2 = step[TV_WDEC_S_VALUE2+:4];
  wire [7:0] oc1 = step[TV_WDEC_S_OC1+:8];
  wire [7:0] oc2 = step[TV_WDEC_S_OC2+:8];
  wire [7:0] ic1 = step[TV_WDEC_S_IC1+:8];
  wire [7:0] ic2 = step[TV_WDEC_S_IC2+:8];
  wire [4:0] tap1 = step[TV_WDEC_S_TAP1+:5];
  wire [4:0] tap2 = step[TV_WDEC_S_TAP2+:5];
  wire live1 = took0 && step[TV_WDEC_S_WEIGHT1] && !dead[ic1];
  wire live2 = took0 && step[TV_WDEC_S_WEIGHT2] && !dead[ic2];
  wire [2:0] placed_step = {2'b00, took0 && w1_0} + {2'b00, took0 && w2_0} + {2'b00, took1 && w1_1} +
      {2'b00, took1 && w2_1};
  wire [2:0] dropped_step = {2'b00, took0 && drop1_0} + {2'b00, took0 && drop2_0} +
      {2'b00, took1 && drop1_1} + {2'b00, took1 && drop2_1};

  // Upstream contract. Records come at restarts with room for them, late
  // masks only for a late record and only clearing bits, and head steps
  // only with a record in place. Each step places a weight or ends its
  // pass, weights lie below OUT_CH and keep stream order, and the head
  // step behind an end belongs to the next record. The weight FIFO level
  // grows only by this stage's pushes and falls by at most one per cycle.
  logic pass_placed;
  logic [7:0] pass_oc;
  logic [5:0] level_after;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_placed <= 1'b0;
      pass_oc     <= '0;
      level_after <= '0;
    end else begin
      level_after <= {1'b0, fifo_level} + {5'd0, push0_valid} + {5'd0, push1_valid};
      if (step_end) begin
        pass_placed <= 1'b0;
      end else if (took0) begin
        if (placed_step != 3'd0) pass_placed <= 1'b1;
        if (took1 && w2_1) pass_oc <= oc2_1;
        else if (took1 && w1_1) pass_oc <= oc1_1;
        else if (w2_0) pass_oc <= oc2_0;
        else if (w1_0) pass_oc <= oc1_0;
      end
    end
  end

  wire placed_0 = w1_0 || w2_0;
  wire [7:0] last_oc_0 = w2_0 ? oc2_0 : oc1_0;

  always @(*) begin
    if (record_push) assume (record_room);
    assume (record_out_ch >= 9'd1 && record_out_ch <= 9'(TV_CH_MAX));
    if (mask_valid) begin
      assume (owed_found);
      assume ((mask_dead & ~owed_dead) == '0);
    end
    if (head0_valid) begin
      assume (ref_count != 3'd0);
      assume (w1_0 || w2_0 || end_0);
      if (w1_0) assume ({1'b0, oc1_0} < out_ch && (!pass_placed || oc1_0 >= pass_oc));
      if (w2_0) assume ({1'b0, oc2_0} < out_ch && (!pass_placed || oc2_0 >= pass_oc) && (!w1_0 || oc2_0 >= oc1_0));
    end
    if (head1_valid) begin
      assume (head0_valid);
      assume (w1_1 || w2_1 || end_1);
      if (end_0) begin
        assume (ref_count >= 3'd2);
      end else begin
        if (w1_1) assume ({1'b0, oc1_1} < out_ch && (!(pass_placed || placed_0) || oc1_1 >= (placed_0 ? last_oc_0 : pass_oc)));
        if (w2_1) assume ({1'b0, oc2_1} < out_ch && (!(pass_placed || placed_0) || oc2_1 >= (placed_0 ? last_oc_0 : pass_oc)) &&
                          (!w1_1 || oc2_1 >= oc1_1));
      end
    end
    if (started && rst_n) begin
      assume ({1'b0, fifo_level} <= level_after && {1'b0, fifo_level} + 6'd1 >= level_after);
    end else begin
      assume (fifo_level == '0);
    end
  end

  // Reference tokens. A weight is live when its channel's mask bit is clear,
  // and live weights keep their order. Filters below next_filter are
  // accounted for, so a live weight at or past it opens its filter and the
  // filters it passes over are empty.
  logic [QUEUE*T_W-1:0] queue;
  logic [2:0] queue_count;
  logic [8:0] next_filter;
  logic [15:0] expect_dropped;
  logic [15:0] expect_placed;
  logic [15:0] expect_layer_placed;
  logic expect_layer_err;

  logic [SEQ*T_W-1:0] expected;
  logic [2:0] expected_count;
  logic [8:0] filter_after;
  logic [T_W-1:0] token;
  logic [15:0] dropped_now;
  logic [15:0] placed_now;
  logic [15:0] count_expected;

  always @(*) begin
    expected = '0;
    for (int i = 0; i < QUEUE; i++) begin
      if (i < queue_count) expected[i*T_W+:T_W] = queue[i*T_W+:T_W];
    end
    expected_count = queue_count;
    filter_after = next_filter;

    if (live1) begin
      token = weight_token(value1, oc1, ic1, tap1, {1'b0, oc1} >= filter_after, {1'b0, oc1} - filter_after);
      expected = expected | ((SEQ * T_W)'(token) << (expected_count * T_W));
      expected_count = expected_count + 3'd1;
      filter_after = {1'b0, oc1} + 9'd1;
    end

    if (live2) begin
      token = weight_token(value2, oc2, ic2, tap2, {1'b0, oc2} >= filter_after, {1'b0, oc2} - filter_after);
      expected = expected | ((SEQ * T_W)'(token) << (expected_count * T_W));
      expected_count = expected_count + 3'd1;
      filter_after = {1'b0, oc2} + 9'd1;
    end

    if (step_end) begin
      token = eop_token(out_ch - filter_after, pass_skip ? expect_layer_err : step_err);
      expected = expected | ((SEQ * T_W)'(token) << (expected_count * T_W));
      expected_count = expected_count + 3'd1;
    end

    dropped_now = expect_dropped + {13'd0, dropped_step};
    placed_now = expect_placed + {13'd0, placed_step};
    count_expected = pass_skip ? expect_layer_placed : dropped_now;
  end

  // Delivered tokens of this cycle, port 0 ahead of port 1, each entry
  // giving its weight and then its end-of-pass
  logic [SEQ*T_W-1:0] delivered;
  logic [SEQ-1:0] delivered_last;
  logic [2:0] delivered_count;

  function automatic logic [T_W-1:0] entry_weight(input logic [TV_WDEC_E_W-1:0] entry);
    return weight_token(entry[TV_WDEC_E_VALUE+:4], entry[TV_WDEC_E_OC+:8], entry[TV_WDEC_E_IC+:8],
                        entry[TV_WDEC_E_TAP+:5], entry[TV_WDEC_E_FIRST],
                        entry[TV_WDEC_E_EMPTY+:9]);
  endfunction

  function automatic logic [T_W-1:0] entry_eop(input logic [TV_WDEC_E_W-1:0] entry);
    return eop_token(entry[TV_WDEC_E_EOP_EMPTY+:9], entry[TV_WDEC_E_ERR]);
  endfunction

  always @(*) begin
    delivered = '0;
    delivered_last = '0;
    delivered_count = '0;

    if (push0_valid && push0_data[TV_WDEC_E_WEIGHT]) begin
      delivered = delivered | ((SEQ * T_W)'(entry_weight(push0_data)) << (delivered_count * T_W));
      delivered_last = delivered_last | (SEQ'(push0_data[TV_WDEC_E_LAST]) << delivered_count);
      delivered_count = delivered_count + 3'd1;
    end
    if (push0_valid && push0_data[TV_WDEC_E_EOP]) begin
      delivered = delivered | ((SEQ * T_W)'(entry_eop(push0_data)) << (delivered_count * T_W));
      delivered_count = delivered_count + 3'd1;
    end

    if (push1_valid && push1_data[TV_WDEC_E_WEIGHT]) begin
      delivered = delivered | ((SEQ * T_W)'(entry_weight(push1_data)) << (delivered_count * T_W));
      delivered_last = delivered_last | (SEQ'(push1_data[TV_WDEC_E_LAST]) << delivered_count);
      delivered_count = delivered_count + 3'd1;
    end
    if (push1_valid && push1_data[TV_WDEC_E_EOP]) begin
      delivered = delivered | ((SEQ * T_W)'(entry_eop(push1_data)) << (delivered_count * T_W));
      delivered_count = delivered_count + 3'd1;
    end
  end

  // What stays pending after this cycle
  wire [SEQ*T_W-1:0] remaining = expected >> (delivered_count * T_W);
  wire [2:0] remaining_count = expected_count - delivered_count;

  // Record updates: a late mask to the oldest record that owes one, a pop
  // at the pass's end and a push behind the records left
  logic [RECORDS-1:0][255:0] dead_next;
  logic [RECORDS-1:0][8:0] out_ch_next;
  logic [RECORDS-1:0] late_next, first_next, skip_next;
  logic [2:0] count_next;

  always @(*) begin
    dead_next   = ref_dead;
    out_ch_next = ref_out_ch;
    late_next   = ref_late;
    first_next  = ref_first;
    skip_next   = ref_skip;
    count_next  = ref_count;
    for (int i = 0; i < RECORDS; i++) begin
      if (mask_valid && ref_oldest[i]) begin
        dead_next[i] = mask_dead;
        late_next[i] = !mask_final;
      end
    end
    if (step_end) begin
      for (int i = 0; i < RECORDS - 1; i++) begin
        dead_next[i]   = dead_next[i+1];
        out_ch_next[i] = out_ch_next[i+1];
        late_next[i]   = late_next[i+1];
        first_next[i]  = first_next[i+1];
        skip_next[i]   = skip_next[i+1];
      end
      count_next = count_next - 3'd1;
    end
    if (record_push) begin
      for (int i = 0; i < RECORDS; i++) begin
        if (count_next == 3'(i)) begin
          dead_next[i]   = record_dead;
          out_ch_next[i] = record_out_ch;
          late_next[i]   = record_late;
          first_next[i]  = record_first;
          skip_next[i]   = record_skip;
        end
      end
      count_next = count_next + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue               <= '0;
      queue_count         <= '0;
      next_filter         <= '0;
      expect_dropped      <= '0;
      expect_placed       <= '0;
      expect_layer_placed <= '0;
      expect_layer_err    <= 1'b0;
      after_end           <= 1'b0;
      ref_dead            <= '0;
      ref_out_ch          <= '0;
      ref_late            <= '0;
      ref_first           <= '0;
      ref_skip            <= '0;
      ref_count           <= '0;
    end else begin
      queue       <= remaining[QUEUE*T_W-1:0];
      queue_count <= remaining_count;
      after_end   <= step_end;
      if (step_end) begin
        next_filter    <= '0;
        expect_dropped <= '0;
        expect_placed  <= '0;
        if (pass_first) begin
          expect_layer_placed <= placed_now;
          expect_layer_err    <= step_err;
        end
      end else begin
        next_filter    <= filter_after;
        expect_dropped <= dropped_now;
        expect_placed  <= placed_now;
      end
      ref_dead   <= dead_next;
      ref_out_ch <= out_ch_next;
      ref_late   <= late_next;
      ref_first  <= first_next;
      ref_skip   <= skip_next;
      ref_count  <= count_next;
    end
  end

  // Token views
  logic [T_W-1:0] expected_at[SEQ];
  logic [T_W-1:0] delivered_at[SEQ];
  logic [T_W-1:0] remaining_at[SEQ];
  logic [T_W-1:0] queue_at[QUEUE];

  always @(*) begin
    for (int i = 0; i < SEQ; i++) begin
      expected_at[i]  = expected[i*T_W+:T_W];
      delivered_at[i] = delivered[i*T_W+:T_W];
      remaining_at[i] = remaining[i*T_W+:T_W];
    end
    for (int i = 0; i < QUEUE; i++) queue_at[i] = queue[i*T_W+:T_W];
  end

  // Pending tokens: none, the held weight, the end-of-pass, or both
  wire queue_weight = queue_count != 3'd0 && !queue_at[0][T_EOP];
  wire queue_eop = (queue_count == 3'd1 && queue_at[0][T_EOP]) ||
      (queue_count == 3'd2 && queue_at[1][T_EOP]);
  wire [T_W-1:0] queue_end = queue_weight ? queue_at[1] : queue_at[0];
  wire [T_W-1:0] held_token = weight_token(
      dut.held_value, dut.held_oc, dut.held_ic, dut.held_tap, dut.held_first, dut.held_empty
  );

  // Records as the stage keeps them, in a ring from its head
  logic [1:0] dut_slot[RECORDS];

  always @(*) begin
    for (int i = 0; i < RECORDS; i++) dut_slot[i] = dut.rec_head + 2'(i);
  end

  // Cover helpers: a step held for the final mask and the mask that frees
  // it, and a pass that has taken a step
  logic released;
  logic pass_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released  <= 1'b0;
      pass_open <= 1'b0;
    end else begin
      released  <= head0_valid && !after_end && unsure0 && mask_valid && mask_final && head_late;
      pass_open <= step_end ? 1'b0 : (took0 ? 1'b1 : pass_open);
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Records and late masks
      assert (record_room == (ref_count != 3'(RECORDS)));
      assert (record_empty == (ref_count == 3'd0));
      assert (record_late_any == owed_found);
      if (record_push) assert (ref_count != 3'(RECORDS));
      if (mask_valid) begin
        assert (dut.mask_to_record == owed_found);
        if (owed_found) assert (dut.owed_index == dut_slot[owed_age]);
      end
      assert (ref_count <= 3'(RECORDS));

      // Takes stay within the valid heads, a second step goes only behind a
      // void first one, nothing goes in the flush cycle or while it must
      // wait for a final mask, and a step that may go does go
      assert (take != 2'd3);
      if (took0) assert (head0_valid && !unsure0 && (void0 || room0));
      if (took1) assert (head1_valid && void0 && !unsure1 && (void1 || room1));
      if (after_end) assert (take == 2'd0);
      if (head0_valid && !after_end && !unsure0 && (void0 || room0)) assert (took0);
      if (head0_valid && !after_end && void0 && head1_valid && !unsure1 && (void1 || room1)) assert (took1);

      // The weight FIFO is never written past its depth
      assert ({1'b0, fifo_level} + {5'd0, push0_valid} + {5'd0, push1_valid} <= 6'd16);

      // Write ports
      if (push1_valid) assert (push0_valid);
      if (push0_valid) assert (push0_data[TV_WDEC_E_WEIGHT] || push0_data[TV_WDEC_E_EOP]);
      if (push1_valid) assert (push1_data[TV_WDEC_E_WEIGHT] && !push1_data[TV_WDEC_E_EOP]);

      // Live weights in order, with their tags and empty counts, and one
      // end-of-pass per pass
      assert (delivered_count <= expected_count);
      for (int i = 0; i < SEQ - 1; i++) begin
        if (i < delivered_count) begin
          assert (delivered_at[i] == expected_at[i]);
          if (!expected_at[i][T_EOP]) begin
            assert (i + 1 < expected_count);
            assert (delivered_last[i] == (expected_at[i+1][T_EOP] ||
                                          expected_at[i+1][T_OC+:8] != expected_at[i][T_OC+:8]));
          end
        end
      end

      // Only the last live weight waits, and the end-of-pass leaves in the
      // cycle after the pass's last step
      assert (remaining_count <= 3'd2);
      if (remaining_count == 3'd2) assert (!remaining_at[0][T_EOP] && remaining_at[1][T_EOP]);
      if (queue_eop) assert (delivered_count >= queue_count);
      assert (busy == (queue_count != 3'd0));

      // Drop report
      assert (report == step_end);
      if (step_end) assert (report_count == count_expected);

      // State that induction needs
      assert (queue_count <= 3'd2);
      if (queue_count == 3'd2) assert (queue_weight && queue_eop);
      assert (dut.held == queue_weight);
      assert (dut.flush == queue_eop);
      assert (after_end == queue_eop);
      if (queue_weight) assert (held_token == queue_at[0]);
      if (queue_eop) assert (queue_end == eop_token(dut.trailing, dut.flush_err));
      if (queue_weight && !queue_eop) begin
        assert (next_filter == {1'b0, dut.held_oc} + 9'd1);
        assert (pass_placed && pass_oc >= dut.held_oc);
      end else begin
        assert (next_filter == '0);
      end
      if (after_end) assert ({1'b0, fifo_level} <= 6'd15);
      assert (dut.dropped == expect_dropped);
      assert (dut.placed == expect_placed);
      assert (dut.layer_placed == expect_layer_placed);
      assert (dut.layer_err == expect_layer_err);
      assert (dut.rec_count == ref_count);
      for (int i = 0; i < RECORDS; i++) begin
        if (ref_held[i]) begin
          assert (dut.rec_dead[dut_slot[i]] == ref_dead[i]);
          assert (dut.rec_out_ch[dut_slot[i]] == ref_out_ch[i]);
          assert (dut.rec_late[dut_slot[i]] == ref_late[i]);
          assert (dut.rec_first[dut_slot[i]] == ref_first[i]);
          assert (dut.rec_skip[dut_slot[i]] == ref_skip[i]);
          assert (ref_out_ch[i] >= 9'd1 && ref_out_ch[i] <= 9'(TV_CH_MAX));
        end
      end
      if (pass_placed) assert (ref_count != 3'd0 && {1'b0, pass_oc} < out_ch);
      if (queue_weight && !queue_eop) assert (ref_count != 3'd0);

      // Reachability: two steps in one cycle with a live weight behind the
      // void one, a late wait that the final mask releases, a second pass's
      // record pushed while the first one drains and its step behind the
      // first pass's end, every record held, a late mask to a record behind
      // the head, two records owing at once, two pushes behind a held weight
      // with a channel dead, a failed pass whose end-of-pass carries its
      // last live weight, and an undecoded dead pass after a failed first
      // pass
      cover (took1 && live1);
      cover (released && took0);
      cover (record_push && ref_count == 3'd1 && pass_open);
      cover (step_end && ref_count >= 3'd2 && head1_valid);
      cover (ref_count == 3'(RECORDS) && pass_open);
      cover (mask_valid && owed_found && !ref_oldest[0]);
      cover (owing_count == 3'd2);
      cover (push1_valid && push0_data[TV_WDEC_E_WEIGHT] && dead != '0);
      cover (push0_valid && push0_data[TV_WDEC_E_WEIGHT] && push0_data[TV_WDEC_E_EOP] &&
             push0_data[TV_WDEC_E_ERR]);
      cover (step_end && pass_skip && expect_layer_placed != '0 && expect_layer_err);
    end
  end

endmodule
