// Formal harness for the drop stage of tv_wdec
module tv_wdec_drop_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [255:0] dead,
    input logic         pass_first,
    input logic         pass_skip,
    input logic         hold_valid_step,
    input logic         hold_weight1,
    input logic         hold_weight2,
    input logic         hold_end,
    input logic         hold_err,
    input logic [  3:0] hold_value1,
    input logic [  3:0] hold_value2,
    input logic [  7:0] hold_oc1,
    input logic [  7:0] hold_oc2,
    input logic [  7:0] hold_ic1,
    input logic [  7:0] hold_ic2,
    input logic [  4:0] hold_tap1,
    input logic [  4:0] hold_tap2,
    input logic [  8:0] hold_out_ch
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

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
      .dead           (dead),
      .pass_first     (pass_first),
      .pass_skip      (pass_skip),
      .hold_valid_step(hold_valid_step),
      .hold_weight1   (hold_weight1),
      .hold_weight2   (hold_weight2),
      .hold_end       (hold_end),
      .hold_err       (hold_err),
      .hold_value1    (hold_value1),
      .hold_value2    (hold_value2),
      .hold_oc1       (hold_oc1),
      .hold_oc2       (hold_oc2),
      .hold_ic1       (hold_ic1),
      .hold_ic2       (hold_ic2),
      .hold_tap1      (hold_tap1),
      .hold_tap2      (hold_tap2),
      .hold_out_ch    (hold_out_ch),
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

  // Upstream contract of the digit stages. Positions only move forward in a
  // pass, every weight lies below OUT_CH, and OUT_CH holds for the whole
  // pass. The stage clears its held weight in the cycle after a pass's last
  // step and would lose a weight arriving then, so that cycle must be empty.
  logic pass_open;
  logic pass_placed;
  logic [7:0] pass_oc;
  logic [8:0] pass_out_ch;
  logic after_end;

  wire step_end = hold_valid_step && hold_end;
  wire decoded1 = hold_valid_step && hold_weight1;
  wire decoded2 = hold_valid_step && hold_weight2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open   <= 1'b0;
      pass_placed <= 1'b0;
      pass_oc     <= '0;
      pass_out_ch <= '0;
      after_end   <= 1'b0;
    end else begin
      after_end <= step_end;
      if (step_end) begin
        pass_open   <= 1'b0;
        pass_placed <= 1'b0;
      end else if (hold_valid_step) begin
        pass_open   <= 1'b1;
        pass_out_ch <= hold_out_ch;
        if (decoded1 || decoded2) pass_placed <= 1'b1;
        if (decoded2) pass_oc <= hold_oc2;
        else if (decoded1) pass_oc <= hold_oc1;
      end
    end
  end

  always @(*) begin
    assume (hold_out_ch >= 9'd1 && hold_out_ch <= 9'(TV_CH_MAX));
    if (pass_open) assume (hold_out_ch == pass_out_ch);
    if (after_end) assume (!hold_valid_step);
    if (decoded1) assume ({1'b0, hold_oc1} < hold_out_ch && (!pass_placed || hold_oc1 >= pass_oc));
    if (decoded2) begin
      assume ({1'b0, hold_oc2} < hold_out_ch && (!pass_placed || hold_oc2 >= pass_oc));
      if (decoded1) assume (hold_oc2 >= hold_oc1);
    end
  end

  // Reference, written from the drop rules. A weight is live when its
  // channel's mask bit is clear, and live weights keep their order. Filters
  // below next_filter are accounted for, so a live weight at or past it
  // opens its filter and the filters it passes over are empty.
  logic [QUEUE*T_W-1:0] queue;
  logic [2:0] queue_count;
  logic [8:0] next_filter;
  logic [15:0] expect_dropped;
  logic [15:0] expect_placed;
  logic [15:0] expect_layer_placed;
  logic expect_layer_err;

  wire live1 = decoded1 && !dead[hold_ic1];
  wire live2 = decoded2 && !dead[hold_ic2];
  wire drop1 = decoded1 && dead[hold_ic1];
  wire drop2 = decoded2 && dead[hold_ic2];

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
      token = weight_token(hold_value1, hold_oc1, hold_ic1, hold_tap1, {1'b0, hold_oc1} >= filter_after,
                           {1'b0, hold_oc1} - filter_after);
      expected = expected | ((SEQ * T_W)'(token) << (expected_count * T_W));
      expected_count = expected_count + 3'd1;
      filter_after = {1'b0, hold_oc1} + 9'd1;
    end

    if (live2) begin
      token = weight_token(hold_value2, hold_oc2, hold_ic2, hold_tap2, {1'b0, hold_oc2} >= filter_after,
                           {1'b0, hold_oc2} - filter_after);
      expected = expected | ((SEQ * T_W)'(token) << (expected_count * T_W));
      expected_count = expected_count + 3'd1;
      filter_after = {1'b0, hold_oc2} + 9'd1;
    end

    if (step_end) begin
      token = eop_token(hold_out_ch - filter_after, pass_skip ? expect_layer_err : hold_err);
      expected = expected | ((SEQ * T_W)'(token) << (expected_count * T_W));
      expected_count = expected_count + 3'd1;
    end

    dropped_now = expect_dropped + 16'(drop1) + 16'(drop2);
    placed_now = expect_placed + 16'(decoded1) + 16'(decoded2);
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue               <= '0;
      queue_count         <= '0;
      next_filter         <= '0;
      expect_dropped      <= '0;
      expect_placed       <= '0;
      expect_layer_placed <= '0;
      expect_layer_err    <= 1'b0;
    end else begin
      queue       <= remaining[QUEUE*T_W-1:0];
      queue_count <= remaining_count;
      if (step_end) begin
        next_filter    <= '0;
        expect_dropped <= '0;
        expect_placed  <= '0;
        if (pass_first) begin
          expect_layer_placed <= placed_now;
          expect_layer_err    <= hold_err;
        end
      end else begin
        next_filter    <= filter_after;
        expect_dropped <= dropped_now;
        expect_placed  <= placed_now;
      end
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

  // Cover helpers: a dropped weight in a filter that has no live weight
  // yet, and one behind the last live weight of its filter
  logic gap_dropped;
  logic [7:0] gap_oc;
  logic tail_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_dropped  <= 1'b0;
      gap_oc       <= '0;
      tail_dropped <= 1'b0;
    end else if (step_end || live2) begin
      gap_dropped  <= 1'b0;
      tail_dropped <= 1'b0;
    end else if (live1) begin
      gap_dropped  <= 1'b0;
      tail_dropped <= drop2 && hold_oc2 == hold_oc1;
    end else begin
      if (drop1 && {1'b0, hold_oc1} >= next_filter) begin
        gap_dropped <= 1'b1;
        gap_oc      <= hold_oc1;
      end
      if (drop2 && {1'b0, hold_oc2} >= next_filter) begin
        gap_dropped <= 1'b1;
        gap_oc      <= hold_oc2;
      end
      if (next_filter != '0 && ((drop1 && {1'b0, hold_oc1} + 9'd1 == next_filter) ||
                                (drop2 && {1'b0, hold_oc2} + 9'd1 == next_filter)))
        tail_dropped <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Write ports
      if (push1_valid) assert (push0_valid);
      if (push0_valid) assert (push0_data[TV_WDEC_E_WEIGHT] || push0_data[TV_WDEC_E_EOP]);
      if (push1_valid) assert (push1_data[TV_WDEC_E_WEIGHT] || push1_data[TV_WDEC_E_EOP]);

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
      assert (dut.dropped == expect_dropped);
      assert (dut.placed == expect_placed);
      assert (dut.layer_placed == expect_layer_placed);
      assert (dut.layer_err == expect_layer_err);

      // Reachability: two pushes behind a held weight with a channel dead, a
      // failed pass whose end-of-pass carries its last live weight, a filter
      // emptied by drops before a live one, a pass with every weight dropped,
      // an undecoded dead pass after a failed first pass, and last on a
      // weight whose filter lost later weights
      cover (push1_valid && push0_data[TV_WDEC_E_WEIGHT] && dead != '0);
      cover (push0_valid && push0_data[TV_WDEC_E_WEIGHT] && push0_data[TV_WDEC_E_EOP] &&
             push0_data[TV_WDEC_E_ERR]);
      cover (live1 && gap_dropped && hold_oc1 > gap_oc);
      cover (step_end && !pass_skip && dropped_now != '0 && filter_after == '0 && hold_out_ch > 9'd1);
      cover (step_end && pass_skip && expect_layer_placed != '0 && expect_layer_err);
      cover (push0_valid && push0_data[TV_WDEC_E_WEIGHT] && push0_data[TV_WDEC_E_LAST] &&
             !push0_data[TV_WDEC_E_EOP] && tail_dropped);
    end
  end

endmodule
