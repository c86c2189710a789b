// Drop-stage checks for tv_wdec_drop, bound to every instance
module tv_wdec_drop_sva (
    input logic clk,
    input logic rst_n,
    input logic [255:0] dead,
    input logic pass_first,
    input logic pass_skip,
    input logic hold_valid_step,
    input logic hold_weight1,
    input logic hold_weight2,
    input logic hold_end,
    input logic hold_err,
    input logic [3:0] hold_value1,
    input logic [3:0] hold_value2,
    input logic [7:0] hold_oc1,
    input logic [7:0] hold_oc2,
    input logic [7:0] hold_ic1,
    input logic [7:0] hold_ic2,
    input logic [4:0] hold_tap1,
    input logic [4:0] hold_tap2,
    input logic [8:0] hold_out_ch,
    input logic push0_valid,
    input logic [47:0] push0_data,
    input logic push1_valid,
    input logic [47:0] push1_data,
    input logic busy,
    input logic report,
    input logic [15:0] report_count
);

  default clocking cb @(posedge clk);
  endclocking

  // The engine clock stops while rst_n is low, so checks wait a few edges
  // after a reset, as in the tv_wdec checker
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  // Weight FIFO entry fields
  localparam int E_EOP_EMPTY = 0;
  localparam int E_EOP = 9;
  localparam int E_EMPTY = 10;
  localparam int E_LAST = 19;
  localparam int E_FIRST = 20;
  localparam int E_TAP = 21;
  localparam int E_IC = 26;
  localparam int E_OC = 34;
  localparam int E_VALUE = 42;
  localparam int E_WEIGHT = 46;
  localparam int E_ERR = 47;

  // Delivered tokens, a weight or an end-of-pass. A weight keeps its empty
  // count only when it opens its filter.
  typedef struct packed {
    logic eop;
    logic err;
    logic first;
    logic [3:0] value;
    logic [7:0] oc;
    logic [7:0] ic;
    logic [4:0] tap;
    logic [8:0] empty;
  } token_t;

  function automatic token_t weight_token(logic [3:0] value, logic [7:0] oc, logic [7:0] ic,
                                          logic [4:0] tap, logic first, logic [8:0] empty);
    token_t token = '0;
    token.value = value;
    token.oc = oc;
    token.ic = ic;
    token.tap = tap;
    token.first = first;
    token.empty = first ? empty : 9'd0;
    return token;
  endfunction

  function automatic token_t eop_token(logic [8:0] empty, logic err);
    token_t token = '0;
    token.eop = 1'b1;
    token.err = err;
    token.empty = empty;
    return token;
  endfunction

  function automatic token_t entry_weight(logic [47:0] entry);
    return weight_token(entry[E_VALUE+:4], entry[E_OC+:8], entry[E_IC+:8], entry[E_TAP+:5],
                        entry[E_FIRST], entry[E_EMPTY+:9]);
  endfunction

  function automatic token_t entry_eop(logic [47:0] entry);
    return eop_token(entry[E_EOP_EMPTY+:9], entry[E_ERR]);
  endfunction

  wire step_end = hold_valid_step && hold_end;
  wire decoded1 = hold_valid_step && hold_weight1;
  wire decoded2 = hold_valid_step && hold_weight2;
  wire live1 = decoded1 && !dead[hold_ic1];
  wire live2 = decoded2 && !dead[hold_ic2];
  wire drop1 = decoded1 && dead[hold_ic1];
  wire drop2 = decoded2 && dead[hold_ic2];

  // Reference. Pending tokens are those the stage still owes, and filters
  // below next_filter are accounted for in the pass.
  localparam int PENDING = 3;
  localparam int SEQ = 6;

  token_t pending[PENDING];
  logic [2:0] pending_count;
  logic [8:0] next_filter;
  logic [15:0] expect_dropped;
  logic [15:0] expect_placed;
  logic [15:0] expect_layer_placed;
  logic expect_layer_err;

  token_t expected[SEQ];
  logic [2:0] expected_count;
  logic [8:0] filter_after;
  logic [15:0] dropped_now;
  logic [15:0] placed_now;
  logic [15:0] count_expected;

  always_comb begin
    for (int i = 0; i < SEQ; i++) expected[i] = '0;
    for (int i = 0; i < PENDING; i++) if (i < pending_count) expected[i] = pending[i];
    expected_count = pending_count;
    filter_after = next_filter;

    if (live1) begin
      expected[expected_count] = weight_token(hold_value1, hold_oc1, hold_ic1, hold_tap1,
                                              {1'b0, hold_oc1} >= filter_after,
                                              {1'b0, hold_oc1} - filter_after);
      expected_count++;
      filter_after = {1'b0, hold_oc1} + 9'd1;
    end

    if (live2) begin
      expected[expected_count] = weight_token(hold_value2, hold_oc2, hold_ic2, hold_tap2,
                                              {1'b0, hold_oc2} >= filter_after,
                                              {1'b0, hold_oc2} - filter_after);
      expected_count++;
      filter_after = {1'b0, hold_oc2} + 9'd1;
    end

    if (step_end) begin
      expected[expected_count] = eop_token(hold_out_ch - filter_after,
                                           pass_skip ? expect_layer_err : hold_err);
      expected_count++;
    end

    dropped_now = expect_dropped + 16'(drop1) + 16'(drop2);
    placed_now = expect_placed + 16'(decoded1) + 16'(decoded2);
    count_expected = pass_skip ? expect_layer_placed : dropped_now;
  end

  // Delivered tokens of this cycle, port 0 first, each entry's weight ahead
  // of its end-of-pass
  token_t delivered[SEQ];
  logic [SEQ-1:0] delivered_last;
  logic [2:0] delivered_count;

  always_comb begin
    for (int i = 0; i < SEQ; i++) delivered[i] = '0;
    delivered_last = '0;
    delivered_count = '0;
    if (push0_valid && push0_data[E_WEIGHT]) begin
      delivered[delivered_count] = entry_weight(push0_data);
      delivered_last[delivered_count] = push0_data[E_LAST];
      delivered_count++;
    end
    if (push0_valid && push0_data[E_EOP]) begin
      delivered[delivered_count] = entry_eop(push0_data);
      delivered_count++;
    end
    if (push1_valid && push1_data[E_WEIGHT]) begin
      delivered[delivered_count] = entry_weight(push1_data);
      delivered_last[delivered_count] = push1_data[E_LAST];
      delivered_count++;
    end
    if (push1_valid && push1_data[E_EOP]) begin
      delivered[delivered_count] = entry_eop(push1_data);
      delivered_count++;
    end
  end

  wire [2:0] remaining_count = expected_count - delivered_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PENDING; i++) pending[i] <= '0;
      pending_count       <= '0;
      next_filter         <= '0;
      expect_dropped      <= '0;
      expect_placed       <= '0;
      expect_layer_placed <= '0;
      expect_layer_err    <= 1'b0;
    end else begin
      // A count past the capacity fails a_pending_bound first
      for (int i = 0; i < PENDING; i++) begin
        pending[i] <= (int'(delivered_count) + i < SEQ) ? expected[int'(delivered_count)+i] : '0;
      end
      pending_count <= (delivered_count <= expected_count && int'(remaining_count) <= PENDING) ?
          remaining_count : '0;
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

  // Upstream rules that the drop-stage proof assumes
  logic pass_open;
  logic pass_placed;
  logic [7:0] pass_oc;
  logic [8:0] pass_out_ch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open   <= 1'b0;
      pass_placed <= 1'b0;
      pass_oc     <= '0;
      pass_out_ch <= '0;
    end else if (step_end) begin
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

  a_step_gap :
  assert property (step_end |=> !hold_valid_step);
  a_out_ch_range :
  assert property (hold_valid_step |-> hold_out_ch >= 9'd1 && hold_out_ch <= 9'd256);
  a_out_ch_kept :
  assert property (hold_valid_step && pass_open |-> hold_out_ch == pass_out_ch);
  a_oc_order1 :
  assert property (decoded1 |-> {1'b0, hold_oc1} < hold_out_ch && (!pass_placed || hold_oc1 >= pass_oc));
  a_oc_order2 :
  assert property (decoded2 |-> {1'b0, hold_oc2} < hold_out_ch && (!pass_placed || hold_oc2 >= pass_oc) &&
                   (!decoded1 || hold_oc2 >= hold_oc1));

  // Write ports
  a_port1_with_port0 :
  assert property (push1_valid |-> push0_valid);
  a_entry_not_void :
  assert property (push0_valid |-> push0_data[E_WEIGHT] || push0_data[E_EOP]);
  a_port1_weight :
  assert property (push1_valid |-> push1_data[E_WEIGHT] && !push1_data[E_EOP]);

  // Live weights in stream order, nothing of a dead channel, first and last
  // on the first and last live weight of each filter, and the empty counts
  a_no_extra :
  assert property (delivered_count <= expected_count);

  for (genvar i = 0; i < SEQ - 1; i++) begin : g_token
    a_token :
    assert property (i < delivered_count |-> delivered[i] == expected[i]);
    a_last :
    assert property (i < delivered_count && !expected[i].eop |-> i + 1 < expected_count &&
                     delivered_last[i] == (expected[i+1].eop || expected[i+1].oc != expected[i].oc));
  end

  // The last live weight alone waits, and each pass gets exactly one
  // end-of-pass, in the cycle after its last step
  a_pending_bound :
  assert property (delivered_count > expected_count || remaining_count <= 2);
  a_pending_shape :
  assert property (delivered_count <= expected_count && remaining_count == 2 |->
                   !expected[delivered_count].eop && expected[delivered_count+1].eop);
  a_eop_next :
  assert property (step_end |=> push0_valid && push0_data[E_EOP]);
  a_eop_only :
  assert property (push0_valid && push0_data[E_EOP] |-> $past(step_end));
  a_busy :
  assert property (busy == (pending_count != 0));

  // Drop report
  a_report :
  assert property (report == step_end);
  a_report_count :
  assert property (step_end |-> report_count == count_expected);

endmodule

bind tv_wdec_drop tv_wdec_drop_sva u_tv_wdec_drop_sva (.*);
