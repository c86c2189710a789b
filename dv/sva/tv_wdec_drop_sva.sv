// Drop-stage checks for tv_wdec_drop, bound to every instance
module tv_wdec_drop_sva (
    input logic clk,
    input logic rst_n,
    input logic record_push,
    input logic [255:0] record_dead,
    input logic record_late,
    input logic [8:0] record_out_ch,
    input logic record_first,
    input logic record_skip,
    input logic record_room,
    input logic record_late_any,
    input logic record_empty,
    input logic mask_valid,
    input logic mask_final,
    input logic [255:0] mask_dead,
    input logic mask_to_record,
    input logic [1:0] owed_index,
    input logic [1:0] rec_head,
    input logic [2:0] rec_count,
    input logic [3:0] rec_late,
    input logic head0_valid,
    input logic [53:0] head0_data,
    input logic head1_valid,
    input logic [53:0] head1_data,
    input logic [1:0] take,
    input logic [4:0] fifo_level,
    input logic push0_valid,
    input logic [47:0] push0_data,
    input logic push1_valid,
    input logic [47:0] push1_data,
    input logic busy,
    input logic report,
    input logic [15:0] report_count
);

  `include "tv_wdec_defs.vh"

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

  localparam int FIFO_DEPTH = 16;

  // Step fields
  localparam int S_WEIGHT1 = 0;
  localparam int S_WEIGHT2 = 1;
  localparam int S_END = 2;
  localparam int S_ERR = 3;
  localparam int S_VALUE1 = 4;
  localparam int S_VALUE2 = 8;
  localparam int S_OC1 = 12;
  localparam int S_OC2 = 20;
  localparam int S_IC1 = 28;
  localparam int S_IC2 = 36;
  localparam int S_TAP1 = 44;
  localparam int S_TAP2 = 49;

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

  // Reference records, oldest first
  localparam int RECORDS = TV_WDEC_RECORDS;
  logic [255:0] rec_dead_ref[RECORDS];
  logic [RECORDS-1:0] rec_late_ref;
  logic [8:0] rec_out_ch_ref[RECORDS];
  logic [RECORDS-1:0] rec_first_ref;
  logic [RECORDS-1:0] rec_skip_ref;
  logic [2:0] rec_count_ref;

  // The oldest record that owes a late mask, and how many owe one
  logic owed_found_ref;
  int owed_age_ref;
  int owing_ref;

  always_comb begin
    owed_found_ref = 1'b0;
    owed_age_ref = 0;
    owing_ref = 0;
    for (int i = RECORDS - 1; i >= 0; i--) begin
      if (i < int'(rec_count_ref) && rec_late_ref[i]) begin
        owed_found_ref = 1'b1;
        owed_age_ref = i;
        owing_ref++;
      end
    end
  end

  wire head_late = rec_count_ref != '0 && rec_late_ref[0];
  wire [255:0] dead = rec_dead_ref[0];
  wire late = head_late;
  wire [8:0] out_ch = rec_out_ch_ref[0];
  wire pass_first = rec_first_ref[0];
  wire pass_skip = rec_skip_ref[0];

  // Records owing a mask as the stage keeps them, oldest at its head
  logic owing_match;

  always_comb begin
    owing_match = 1'b1;
    for (int i = 0; i < RECORDS; i++) begin
      if (i < int'(rec_count_ref)) begin
        owing_match = owing_match && rec_late[TV_WDEC_REC_W'(rec_head+TV_WDEC_REC_W'(i))] == rec_late_ref[i];
      end
    end
  end

  // Head steps as the drop rules see them. A set bit of a mask that is not
  // final may still clear, so such a weight and the pass's end must wait.
  function automatic logic live_of(logic [53:0] step, int second, logic [255:0] mask);
    return second ? step[S_WEIGHT2] && !mask[step[S_IC2+:8]] : step[S_WEIGHT1] && !mask[step[S_IC1+:8]];
  endfunction

  function automatic logic drop_of(logic [53:0] step, int second, logic [255:0] mask);
    return second ? step[S_WEIGHT2] && mask[step[S_IC2+:8]] : step[S_WEIGHT1] && mask[step[S_IC1+:8]];
  endfunction

  wire unsure0 = late && (drop_of(head0_data, 0, dead) || drop_of(head0_data, 1, dead) || head0_data[S_END]);
  wire unsure1 = late && (drop_of(head1_data, 0, dead) || drop_of(head1_data, 1, dead) || head1_data[S_END]);
  wire void0 = !unsure0 && !live_of(head0_data, 0, dead) && !live_of(head0_data, 1, dead) && !head0_data[S_END];
  wire void1 = !unsure1 && !live_of(head1_data, 0, dead) && !live_of(head1_data, 1, dead) && !head1_data[S_END];
  wire room0 = int'(fifo_level) <= FIFO_DEPTH - (head0_data[S_END] ? 3 : 2);
  wire room1 = int'(fifo_level) <= FIFO_DEPTH - (head1_data[S_END] ? 3 : 2);

  // The cycle after a pass's end takes nothing
  logic flush_ref;
  wire took0 = take != 2'd0;
  wire took1 = take == 2'd2;

  // The step whose live weights and end this cycle delivers
  wire [53:0] step = took1 ? head1_data : head0_data;
  wire step_end = took0 && step[S_END];
  wire step_err = step[S_ERR];
  wire live1 = took0 && live_of(step, 0, dead);
  wire live2 = took0 && live_of(step, 1, dead);
  wire [3:0] value1 = step[S_VALUE1+:4];
  wire [3:0] value2 = step[S_VALUE2+:4];
  wire [7:0] oc1 = step[S_OC1+:8];
  wire [7:0] oc2 = step[S_OC2+:8];
  wire [7:0] ic1 = step[S_IC1+:8];
  wire [7:0] ic2 = step[S_IC2+:8];
  wire [4:0] tap1 = step[S_TAP1+:5];
  wire [4:0] tap2 = step[S_TAP2+:5];

  // Weights placed and dropped over both taken steps
  wire [2:0] placed_step = 3'(took0 && head0_data[S_WEIGHT1]) + 3'(took0 && head0_data[S_WEIGHT2]) +
      3'(took1 && head1_data[S_WEIGHT1]) + 3'(took1 && head1_data[S_WEIGHT2]);
  wire [2:0] dropped_step = 3'(took0 && drop_of(head0_data, 0, dead)) +
      3'(took0 && drop_of(head0_data, 1, dead)) + 3'(took1 && drop_of(head1_data, 0, dead)) +
      3'(took1 && drop_of(head1_data, 1, dead));

  // Reference tokens. Pending tokens are those the stage still owes, and
  // filters below next_filter are accounted for in the pass.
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
      expected[expected_count] = weight_token(value1, oc1, ic1, tap1, {1'b0, oc1} >= filter_after,
                                              {1'b0, oc1} - filter_after);
      expected_count++;
      filter_after = {1'b0, oc1} + 9'd1;
    end

    if (live2) begin
      expected[expected_count] = weight_token(value2, oc2, ic2, tap2, {1'b0, oc2} >= filter_after,
                                              {1'b0, oc2} - filter_after);
      expected_count++;
      filter_after = {1'b0, oc2} + 9'd1;
    end

    if (step_end) begin
      expected[expected_count] = eop_token(out_ch - filter_after, pass_skip ? expect_layer_err : step_err);
      expected_count++;
    end

    dropped_now = expect_dropped + 16'(dropped_step);
    placed_now = expect_placed + 16'(placed_step);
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

  // Record updates: a late mask to the oldest record that owes one, a pop
  // at the pass's end and a push behind the records left
  logic [255:0] next_dead[RECORDS];
  logic [RECORDS-1:0] next_late;
  logic [8:0] next_out_ch[RECORDS];
  logic [RECORDS-1:0] next_first;
  logic [RECORDS-1:0] next_skip;
  logic [2:0] next_count;

  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      next_dead[i] = rec_dead_ref[i];
      next_out_ch[i] = rec_out_ch_ref[i];
    end
    next_late  = rec_late_ref;
    next_first = rec_first_ref;
    next_skip  = rec_skip_ref;
    next_count = rec_count_ref;
    if (mask_valid && owed_found_ref) begin
      next_dead[owed_age_ref] = mask_dead;
      next_late[owed_age_ref] = !mask_final;
    end
    if (step_end) begin
      for (int i = 0; i < RECORDS - 1; i++) begin
        next_dead[i] = next_dead[i+1];
        next_late[i] = next_late[i+1];
        next_out_ch[i] = next_out_ch[i+1];
        next_first[i] = next_first[i+1];
        next_skip[i] = next_skip[i+1];
      end
      next_count = next_count - 3'd1;
    end
    if (record_push && int'(next_count) < RECORDS) begin
      next_dead[next_count] = record_dead;
      next_late[next_count] = record_late;
      next_out_ch[next_count] = record_out_ch;
      next_first[next_count] = record_first;
      next_skip[next_count] = record_skip;
    end
    if (record_push) next_count = next_count + 3'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PENDING; i++) pending[i] <= '0;
      pending_count       <= '0;
      next_filter         <= '0;
      expect_dropped      <= '0;
      expect_placed       <= '0;
      expect_layer_placed <= '0;
      expect_layer_err    <= 1'b0;
      flush_ref           <= 1'b0;
      rec_count_ref       <= '0;
      rec_late_ref        <= '0;
      rec_first_ref       <= '0;
      rec_skip_ref        <= '0;
      for (int i = 0; i < RECORDS; i++) begin
        rec_dead_ref[i]   <= '0;
        rec_out_ch_ref[i] <= '0;
      end
    end else begin
      // A count past the capacity fails a_pending_bound first
      for (int i = 0; i < PENDING; i++) begin
        pending[i] <= (int'(delivered_count) + i < SEQ) ? expected[int'(delivered_count)+i] : '0;
      end
      pending_count <= (delivered_count <= expected_count && int'(remaining_count) <= PENDING) ?
          remaining_count : '0;
      flush_ref <= step_end;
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
      for (int i = 0; i < RECORDS; i++) begin
        rec_dead_ref[i]   <= next_dead[i];
        rec_out_ch_ref[i] <= next_out_ch[i];
      end
      rec_late_ref  <= next_late;
      rec_first_ref <= next_first;
      rec_skip_ref  <= next_skip;
      rec_count_ref <= next_count;
    end
  end

  // Upstream rules: records at restarts and masks for late records only,
  // steps of a pass with its record in place, and weights in stream order
  // below OUT_CH
  logic pass_placed;
  logic [7:0] pass_oc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_placed <= 1'b0;
      pass_oc     <= '0;
    end else if (step_end) begin
      pass_placed <= 1'b0;
    end else if (took0) begin
      if (placed_step != 3'd0) pass_placed <= 1'b1;
      if (took1 && head1_data[S_WEIGHT2]) pass_oc <= head1_data[S_OC2+:8];
      else if (took1 && head1_data[S_WEIGHT1]) pass_oc <= head1_data[S_OC1+:8];
      else if (head0_data[S_WEIGHT2]) pass_oc <= head0_data[S_OC2+:8];
      else if (head0_data[S_WEIGHT1]) pass_oc <= head0_data[S_OC1+:8];
    end
  end

  function automatic logic order_ok(logic [53:0] step, logic placed, logic [7:0] oc, logic [8:0] limit);
    logic ok = 1'b1;
    if (step[S_WEIGHT1]) ok = ok && {1'b0, step[S_OC1+:8]} < limit && (!placed || step[S_OC1+:8] >= oc);
    if (step[S_WEIGHT2]) ok = ok && {1'b0, step[S_OC2+:8]} < limit && (!placed || step[S_OC2+:8] >= oc) &&
        (!step[S_WEIGHT1] || step[S_OC2+:8] >= step[S_OC1+:8]);
    return ok;
  endfunction

  wire head0_last_placed = head0_data[S_WEIGHT1] || head0_data[S_WEIGHT2];
  wire [7:0] head0_last_oc = head0_data[S_WEIGHT2] ? head0_data[S_OC2+:8] : head0_data[S_OC1+:8];

  a_record_out_ch :
  assert property (record_push |-> record_out_ch >= 9'd1 && record_out_ch <= 9'd256);
  a_record_overflow :
  assert property (record_push |-> int'(rec_count_ref) != RECORDS || step_end);
  a_record_underflow :
  assert property (head0_valid |-> rec_count_ref != '0);
  a_mask_owed :
  assert property (mask_valid |-> owed_found_ref);
  a_mask_clears :
  assert property (mask_valid |-> (mask_dead & ~rec_dead_ref[owed_age_ref]) == '0);
  a_head_order :
  assert property (head1_valid |-> head0_valid);
  a_step_order0 :
  assert property (took0 |-> order_ok(head0_data, pass_placed, pass_oc, out_ch));
  a_step_order1 :
  assert property (took1 |-> order_ok(head1_data, pass_placed || head0_last_placed,
                                      head0_last_placed ? head0_last_oc : pass_oc, out_ch));

  // Records as the stage reports them. No record is pushed while all are
  // held, even in the cycle of a pass end, and a late mask goes to the
  // oldest record that owes one.
  a_record_count :
  assert property (rec_count == rec_count_ref);
  a_record_room :
  assert property (record_room == (int'(rec_count_ref) != RECORDS));
  a_record_empty :
  assert property (record_empty == (rec_count_ref == '0));
  a_record_late_any :
  assert property (record_late_any == owed_found_ref);
  a_push_with_room :
  assert property (record_push |-> record_room);
  a_push_not_full :
  assert property (record_push |-> int'(rec_count_ref) < RECORDS);
  a_mask_to_oldest :
  assert property (mask_valid |-> mask_to_record == owed_found_ref && (!owed_found_ref ||
                   owed_index == TV_WDEC_REC_W'(rec_head + TV_WDEC_REC_W'(owed_age_ref))));

  // A record owes a mask exactly while its reference record does. The
  // stage cannot know how many late passes tv_loop sends, so the limit of
  // two is checked at the port by the tv_wdec checker.
  a_owing_records :
  assert property (owing_match);

  // Takes: never past the valid head steps, a second step only behind a
  // void first one, nothing in the flush cycle and nothing that must wait
  // for a final mask. A step that may go does go.
  a_take_range :
  assert property (take != 2'd3 && (!took0 || head0_valid) && (!took1 || head1_valid));
  a_take_behind_void :
  assert property (took1 |-> void0);
  a_take_flush :
  assert property (flush_ref |-> take == 2'd0);
  a_take_sure0 :
  assert property (took0 |-> !unsure0);
  a_take_sure1 :
  assert property (took1 |-> !unsure1);
  a_take_room0 :
  assert property (took0 && !void0 |-> room0);
  a_take_room1 :
  assert property (took1 && !void1 |-> room1);
  a_take_ready0 :
  assert property (head0_valid && !flush_ref && !unsure0 && (void0 || room0) |-> took0);
  a_take_ready1 :
  assert property (head0_valid && !flush_ref && void0 && head1_valid && !unsure1 && (void1 || room1) |-> took1);
  a_fifo_depth :
  assert property (int'(fifo_level) + int'(push0_valid) + int'(push1_valid) <= FIFO_DEPTH);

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
  assert property (push0_valid && push0_data[E_EOP] |-> flush_ref);
  a_busy :
  assert property (busy == (pending_count != 0));

  // Drop report, with the placed count and error flag of the layer's first
  // pass for an undecoded dead pass
  a_report :
  assert property (report == step_end);
  a_report_count :
  assert property (step_end |-> report_count == count_expected);

  c_take_two :
  cover property (took1);
  c_take_two_end :
  cover property (took1 && head1_data[S_END]);
  c_late_wait :
  cover property (head0_valid && !flush_ref && unsure0);
  c_late_release :
  cover property (mask_valid && mask_final && head_late && head0_valid && unsure0 ##1 took0);
  c_second_record :
  cover property (record_push && rec_count_ref == 3'd1 && head0_valid);
  c_records_full :
  cover property (int'(rec_count_ref) == RECORDS);
  c_mask_behind_head :
  cover property (mask_valid && owed_found_ref && owed_age_ref != 0);
  c_two_owing :
  cover property (owing_ref == 2);

endmodule

bind tv_wdec_drop tv_wdec_drop_sva u_tv_wdec_drop_sva (.*);
