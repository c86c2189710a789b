// Protocol checks for tv_wdec, bound to every instance
module tv_wdec_sva (
    input logic clk,
    input logic rst_n,
    input logic loop_pass_valid,
    input logic wdec_pass_ready,
    input logic [3:0] loop_pass_kind,
    input logic [15:0] loop_pass_w_offset,
    input logic [15:0] loop_pass_w_bytes,
    input logic [4:0] loop_pass_taps,
    input logic [8:0] loop_pass_in_ch,
    input logic [8:0] loop_pass_out_ch,
    input logic [255:0] loop_pass_dead,
    input logic loop_pass_first,
    input logic loop_pass_w8,
    input logic [6:0] loop_pass_h_ch,
    input logic [63:0] loop_pass_dead_h,
    input logic loop_pass_late,
    input logic loop_mask_valid,
    input logic loop_mask_final,
    input logic [255:0] loop_mask_dead,
    input logic wdec_slot_req,
    input logic [9:0] wdec_slot_addr,
    input logic dma_slot_gnt,
    input logic dma_slot_rvalid,
    input logic wdec_term_valid,
    input logic loop_term_ready,
    input logic wdec_term_eop,
    input logic wdec_term_err,
    input logic wdec_term_neg,
    input logic [1:0] wdec_term_shift,
    input logic wdec_term_first,
    input logic wdec_term_last,
    input logic [7:0] wdec_term_oc,
    input logic [7:0] wdec_term_ic,
    input logic [4:0] wdec_term_tap,
    input logic [8:0] wdec_term_empty,
    input logic wdec_term_dense,
    input logic [63:0] wdec_term_lane_nz,
    input logic [63:0] wdec_term_lane_neg,
    input logic [191:0] wdec_term_lane_shift,
    input logic wdec_term_h,
    input logic wdec_drop_valid,
    input logic [15:0] wdec_drop_count,
    input logic wdec_check_valid,
    input logic wdec_check_err,
    input logic weight_push,
    input logic weight_room,
    input logic word_push,
    input logic word_room,
    input logic pass_restart,
    input logic check_start,
    input logic grant_head,
    input logic grant_main,
    input logic push1_valid,
    input logic [47:0] push0_data,
    input logic [47:0] push1_data,
    input logic push1_room,
    input logic skip_start,
    input logic skip_first,
    input logic [255:0] skip_live,
    input logic drop_take0,
    input logic drop_take1,
    input logic [53:0] drop_step0,
    input logic [53:0] drop_step1,
    input logic drop_end,
    input logic held,
    input logic [3:0] held_value,
    input logic [7:0] held_oc,
    input logic [7:0] held_ic,
    input logic [4:0] held_tap,
    input logic issue,
    input logic issue_alone_eof,
    input logic oc_pair_discard,
    input logic late_stall,
    input logic queue_skip,
    input logic queued_late,
    input logic [3:0] drop_rec_late,
    input logic [1:0] drop_rec_head,
    input logic [2:0] drop_rec_count
);

  default clocking cb @(posedge clk);
  endclocking

  // The engine clock stops while rst_n is low, and a disable iff is only
  // evaluated at clock edges. We hold the checks off for a few edges after
  // any reset to drop attempts that started before it.
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  // Term port holds while stalled
  property p_term_hold;
    wdec_term_valid && !loop_term_ready |=> wdec_term_valid && $stable(
        {wdec_term_eop, wdec_term_err, wdec_term_neg, wdec_term_shift, wdec_term_first, wdec_term_last,
                 wdec_term_oc, wdec_term_ic, wdec_term_tap, wdec_term_dense, wdec_term_lane_nz,
                 wdec_term_lane_neg, wdec_term_lane_shift, wdec_term_h}
    );
  endproperty
  a_term_hold :
  assert property (p_term_hold);

  a_empty_hold :
  assert property (wdec_term_valid && !loop_term_ready &&
                                 (wdec_term_first || wdec_term_eop) |=> $stable(
      wdec_term_empty
  ));

  // Pass request holds until taken
  a_pass_hold :
  assert property (loop_pass_valid && !wdec_pass_ready |=> loop_pass_valid && $stable(
      {loop_pass_kind, loop_pass_w_offset, loop_pass_w_bytes, loop_pass_taps, loop_pass_in_ch, loop_pass_out_ch,
       loop_pass_dead, loop_pass_w8, loop_pass_h_ch, loop_pass_dead_h, loop_pass_late}
  ));

  // Slot port
  a_grant_on_request :
  assert property (dma_slot_gnt |-> wdec_slot_req);
  a_data_after_grant :
  assert property (dma_slot_gnt |-> ##2 dma_slot_rvalid);
  a_data_needs_grant :
  assert property (dma_slot_rvalid |-> $past(dma_slot_gnt, 2));

  // Pass and filter order
  logic [7:0] passes_open;
  logic in_filter;
  wire pass_take = loop_pass_valid && wdec_pass_ready;
  wire term_take = wdec_term_valid && loop_term_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_open <= '0;
      in_filter   <= 1'b0;
    end else begin
      passes_open <= passes_open + pass_take - (term_take && wdec_term_eop);
      if (term_take && !wdec_term_eop) begin
        in_filter <= !wdec_term_last;
      end
    end
  end

  a_term_in_pass :
  assert property (wdec_term_valid |-> passes_open != 0);
  a_first_opens :
  assert property (term_take && !wdec_term_eop |-> wdec_term_first == !in_filter);
  a_eop_closed :
  assert property (term_take && wdec_term_eop |-> !in_filter);
  a_eop_plain :
  assert property (wdec_term_valid && wdec_term_eop |->
                                !wdec_term_first && !wdec_term_last && !wdec_term_dense);
  a_sparse_lanes :
  assert property (wdec_term_valid && !wdec_term_dense |-> wdec_term_lane_nz == '0);
  a_h_dense :
  assert property (wdec_term_valid && wdec_term_h |-> wdec_term_dense);
  a_err_on_eop :
  assert property (wdec_term_valid && wdec_term_err |-> wdec_term_eop);

  // Pass masks, kept from the request until the pass's end-of-pass token and
  // its drop report. Terms belong to the oldest pass without a token, and
  // reports come in pass order.
  localparam int unsigned PASS_RING = 32;
  localparam logic [3:0] KIND_DWCONV = 4'd1;
  localparam logic [3:0] KIND_FC = 4'd5;

  logic [255:0] ring_dead  [PASS_RING];
  logic [255:0] ring_live  [PASS_RING];
  logic [  3:0] ring_kind  [PASS_RING];
  logic [  8:0] ring_in_ch [PASS_RING];
  logic [  8:0] ring_out_ch[PASS_RING];
  logic         ring_w8    [PASS_RING];
  logic         ring_late  [PASS_RING];
  logic         ring_was_late[PASS_RING];
  logic [31:0]  ring_final_at[PASS_RING];
  logic [31:0]  cycles;
  logic [31:0] passes_taken, passes_ended, passes_reported;

  // Passes whose final late mask is still owed, oldest first. Each late mask
  // replaces the pass's mask, which marks every channel that may be dead,
  // and only the final one ends the wait.
  localparam int unsigned LATE_QUEUE = 4;
  logic [31:0] late_pass[LATE_QUEUE];
  logic [2:0] late_count;
  wire [31:0] late_oldest = late_pass[0];

  function automatic logic [255:0] live_of(logic [255:0] dead, logic [8:0] in_ch);
    logic [255:0] live;
    for (int c = 0; c < 256; c++) live[c] = !dead[c] && c < in_ch;
    return live;
  endfunction

  function automatic int lowest(logic [255:0] bits);
    for (int c = 0; c < 256; c++) if (bits[c]) return c;
    return 0;
  endfunction

  function automatic int highest(logic [255:0] bits);
    for (int c = 255; c >= 0; c--) if (bits[c]) return c;
    return 0;
  endfunction

  // Dense words left unfetched, IN_CH - live per group, or IN_CH - 1
  function automatic int dense_dropped(logic [255:0] live, logic [8:0] in_ch, logic [8:0] out_ch);
    int groups = (int'(out_ch) + 63) / 64;
    int count = $countones(live);
    return groups * (int'(in_ch) - (count == 0 ? 1 : count));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_taken    <= '0;
      passes_ended    <= '0;
      passes_reported <= '0;
      late_count      <= '0;
      cycles          <= '0;
    end else begin
      cycles <= cycles + 32'd1;
      if (loop_mask_valid) begin
        ring_dead[late_oldest%PASS_RING] <= loop_mask_dead;
        ring_live[late_oldest%PASS_RING] <= live_of(loop_mask_dead, ring_in_ch[late_oldest%PASS_RING]);
        ring_late[late_oldest%PASS_RING] <= !loop_mask_final;
        ring_final_at[late_oldest%PASS_RING] <= cycles;
        if (loop_mask_final) for (int i = 0; i < LATE_QUEUE - 1; i++) late_pass[i] <= late_pass[i+1];
      end
      if (pass_take && loop_pass_late) late_pass[late_count-3'(loop_mask_valid && loop_mask_final)] <= passes_taken;
      late_count <= late_count + 3'(pass_take && loop_pass_late) - 3'(loop_mask_valid && loop_mask_final);
      if (pass_take) begin
        ring_dead[passes_taken%PASS_RING]   <= loop_pass_dead;
        ring_live[passes_taken%PASS_RING]   <= live_of(loop_pass_dead, loop_pass_in_ch);
        ring_kind[passes_taken%PASS_RING]   <= loop_pass_kind;
        ring_in_ch[passes_taken%PASS_RING]  <= loop_pass_in_ch;
        ring_out_ch[passes_taken%PASS_RING] <= loop_pass_out_ch;
        ring_w8[passes_taken%PASS_RING]     <= loop_pass_w8;
        ring_late[passes_taken%PASS_RING]   <= loop_pass_late;
        ring_was_late[passes_taken%PASS_RING] <= loop_pass_late;
      end
      passes_taken    <= passes_taken + pass_take;
      passes_ended    <= passes_ended + (term_take && wdec_term_eop);
      passes_reported <= passes_reported + wdec_drop_valid;
    end
  end

  wire [255:0] term_dead = ring_dead[passes_ended%PASS_RING];
  wire [255:0] term_live = ring_live[passes_ended%PASS_RING];
  wire term_depthwise = ring_kind[passes_ended%PASS_RING] == KIND_DWCONV;
  wire [7:0] term_channel = term_depthwise ? wdec_term_oc : wdec_term_ic;
  wire term_w8 = ring_w8[passes_ended%PASS_RING];
  wire report_dense = ring_kind[passes_reported%PASS_RING] == KIND_FC && !ring_w8[passes_reported%PASS_RING];
  wire report_w8 = ring_w8[passes_reported%PASS_RING];
  wire [255:0] report_live = ring_live[passes_reported%PASS_RING];

  a_ring_room :
  assert property (passes_taken - passes_ended < PASS_RING && passes_taken - passes_reported < PASS_RING);

  // Late masks: only on a sparse first pass, one per late request and after
  // its take, only ever clearing bits of the request's mask
  a_late_request :
  assert property (pass_take && loop_pass_late |->
                   loop_pass_first && loop_pass_kind != KIND_FC && !loop_pass_w8);
  a_late_owed :
  assert property (loop_mask_valid |-> late_count != '0);
  a_late_room :
  assert property (late_count < 3'(LATE_QUEUE));
  a_late_subset :
  assert property (loop_mask_valid |-> (loop_mask_dead & ~ring_dead[late_oldest%PASS_RING]) == '0);

  // tv_loop sends a late first request early only while the layer before
  // still owes its final mask, so at most two passes owe one. Each of them
  // is the queued request or holds a drop-stage record that owes the mask.
  int records_owing;
  always_comb begin
    records_owing = 0;
    for (int i = 0; i < 4; i++)
      if (i < int'(drop_rec_count)) records_owing += int'(drop_rec_late[2'(drop_rec_head+2'(i))]);
  end
  a_late_two :
  assert property (late_count <= 3'd2);
  a_late_held :
  assert property (int'(late_count) == records_owing + int'(queued_late));
  c_late_two :
  cover property (late_count == 3'd2);

  // No sparse term for a dead channel
  a_sparse_live :
  assert property (term_take && !wdec_term_eop && !wdec_term_dense |-> !term_dead[term_channel]);

  // INT4 dense terms name live elements, or element 0 of a group with none
  // live, and first and last sit on the lowest and highest of them. INT8
  // terms have a checker of their own.
  a_dense_live :
  assert property (term_take && wdec_term_dense && !term_w8 |->
                   term_live[wdec_term_ic] || (wdec_term_ic == 8'd0 && term_live == '0));
  a_dense_first :
  assert property (term_take && wdec_term_dense && !term_w8 && wdec_term_first |-> int'(wdec_term_ic) == lowest(
      term_live
  ));
  a_dense_last :
  assert property (term_take && wdec_term_dense && !term_w8 && wdec_term_last |-> int'(wdec_term_ic) == highest(
      term_live
  ));

  // Within a filter every term keeps the filter's output channel
  logic [7:0] filter_oc;
  always_ff @(posedge clk) if (term_take && !wdec_term_eop) filter_oc <= wdec_term_oc;
  a_filter_oc :
  assert property (term_take && !wdec_term_eop && !wdec_term_first |-> wdec_term_oc == filter_oc);

  // One drop report per pass, never ahead of its request, and at the latest
  // in the cycle after the pass's end-of-pass token is taken
  a_report_has_pass :
  assert property (wdec_drop_valid |-> passes_reported < passes_taken);
  a_report_in_time :
  assert property (passes_reported >= $past(passes_ended));
  a_dense_report :
  assert property (wdec_drop_valid && report_dense |-> int'(wdec_drop_count) == dense_dropped(
      report_live, ring_in_ch[passes_reported%PASS_RING], ring_out_ch[passes_reported%PASS_RING]
  ));

  c_mask_none_dead :
  cover property (pass_take && live_of(
      loop_pass_dead, loop_pass_in_ch
  ) == live_of(
      '0, loop_pass_in_ch
  ));
  c_mask_all_dead :
  cover property (pass_take && loop_pass_kind != KIND_FC && !loop_pass_w8 && live_of(
      loop_pass_dead, loop_pass_in_ch
  ) == '0);
  c_dense_all_dead :
  cover property (pass_take && loop_pass_kind == KIND_FC && !loop_pass_w8 && live_of(
      loop_pass_dead, loop_pass_in_ch
  ) == '0);
  c_sparse_dropped :
  cover property (wdec_drop_valid && !report_dense && !report_w8 && wdec_drop_count != '0);

  // Slot words stay inside the stream. Head words belong to the queued pass
  // and main words to the running one, which takes the queued stream at
  // its restart.
  logic [16:0] queued_first, queued_last, running_first, running_last;
  logic queued_none, running_none;
  wire [16:0] take_last = {1'b0, loop_pass_w_offset} + {1'b0, loop_pass_w_bytes} - 17'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_first  <= '0;
      queued_last   <= '0;
      queued_none   <= 1'b1;
      running_first <= '0;
      running_last  <= '0;
      running_none  <= 1'b1;
    end else if (pass_take) begin
      queued_first <= {6'd0, loop_pass_w_offset[15:5]};
      queued_last  <= {5'd0, take_last[16:5]};
      queued_none  <= loop_pass_w_bytes == '0;
    end else if (pass_restart) begin
      running_first <= queued_first;
      running_last  <= queued_last;
      running_none  <= queued_none;
    end
  end

  a_head_in_stream :
  assert property (grant_head |-> !queued_none && {7'd0, wdec_slot_addr} >= queued_first &&
                   {7'd0, wdec_slot_addr} <= queued_last);
  a_main_in_stream :
  assert property (grant_main |-> !running_none && {7'd0, wdec_slot_addr} >= running_first &&
                   {7'd0, wdec_slot_addr} <= running_last);

  // Internal FIFOs are never pushed when full
  a_weight_fifo_room :
  assert property (weight_push |-> weight_room);
  a_weight_fifo_room2 :
  assert property (push1_valid |-> weight_push && push1_room);
  a_word_fifo_room :
  assert property (word_push |-> word_room);

  // Weight FIFO entries, as the drop stage packs them
  localparam int E_EOP = 9;
  localparam int E_TAP = 21;
  localparam int E_IC = 26;
  localparam int E_OC = 34;
  localparam int E_VALUE = 42;
  localparam int E_WEIGHT = 46;

  function automatic logic [20:0] entry_key(logic [47:0] entry);
    return {entry[E_OC+:8], entry[E_IC+:8], entry[E_TAP+:5]};
  endfunction

  function automatic logic [24:0] weight_sign(logic [7:0] oc, logic [7:0] ic, logic [4:0] tap,
                                              logic [3:0] value);
    return {oc, ic, tap, value};
  endfunction

  // Two pushes per cycle keep stream order: within a pass every weight
  // entry lies past the one before it, port 1 behind port 0
  logic order_open;
  logic [20:0] order_last;
  wire push0_weight = weight_push && push0_data[E_WEIGHT];
  wire push1_weight = push1_valid && push1_data[E_WEIGHT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_open <= 1'b0;
      order_last <= '0;
    end else if (weight_push && push0_data[E_EOP]) begin
      order_open <= 1'b0;
    end else if (push1_weight) begin
      order_open <= 1'b1;
      order_last <= entry_key(push1_data);
    end else if (push0_weight) begin
      order_open <= 1'b1;
      order_last <= entry_key(push0_data);
    end
  end

  a_push_order :
  assert property (push0_weight && order_open |-> entry_key(push0_data) > order_last);
  a_push_pair_order :
  assert property (push1_valid |-> push0_weight && !push0_data[E_EOP] && push1_weight && entry_key(
      push1_data
  ) > entry_key(
      push0_data
  ));
  a_push_eop_alone :
  assert property (push1_valid |-> !push1_data[E_EOP]);

  // Drop stage invariant. Every weight the walk places either leaves in a
  // FIFO entry or is dropped, with its position and value, and a weight is
  // dropped exactly when the mask of its pass marks its channel dead. The
  // drop stage takes up to two queued steps per cycle, and they belong to
  // the oldest pass without a report.
  localparam int S_WEIGHT1 = 0;
  localparam int S_WEIGHT2 = 1;
  localparam int S_VALUE1 = 4;
  localparam int S_VALUE2 = 8;
  localparam int S_OC1 = 12;
  localparam int S_OC2 = 20;
  localparam int S_IC1 = 28;
  localparam int S_IC2 = 36;
  localparam int S_TAP1 = 44;
  localparam int S_TAP2 = 49;
  wire [255:0] drop_dead = ring_dead[passes_reported%PASS_RING];
  function automatic logic [24:0] step_sign(logic [53:0] step, int second);
    return second ? weight_sign(step[S_OC2+:8], step[S_IC2+:8], step[S_TAP2+:5], step[S_VALUE2+:4]) :
        weight_sign(step[S_OC1+:8], step[S_IC1+:8], step[S_TAP1+:5], step[S_VALUE1+:4]);
  endfunction
  wire in1 = drop_take0 && drop_step0[S_WEIGHT1];
  wire in2 = drop_take0 && drop_step0[S_WEIGHT2];
  wire in3 = drop_take1 && drop_step1[S_WEIGHT1];
  wire in4 = drop_take1 && drop_step1[S_WEIGHT2];
  wire dropped1 = in1 && drop_dead[drop_step0[S_IC1+:8]];
  wire dropped2 = in2 && drop_dead[drop_step0[S_IC2+:8]];
  wire dropped3 = in3 && drop_dead[drop_step1[S_IC1+:8]];
  wire dropped4 = in4 && drop_dead[drop_step1[S_IC2+:8]];
  logic [24:0] sign_in, sign_out;
  logic [31:0] count_in, count_out;
  function automatic logic [24:0] entry_sign(logic [47:0] entry);
    return weight_sign(entry[E_OC+:8], entry[E_IC+:8], entry[E_TAP+:5], entry[E_VALUE+:4]);
  endfunction
  wire [24:0] sign_in_next = sign_in ^ (in1 ? step_sign(drop_step0, 0) : '0) ^
      (in2 ? step_sign(drop_step0, 1) : '0) ^ (in3 ? step_sign(drop_step1, 0) : '0) ^
      (in4 ? step_sign(drop_step1, 1) : '0);
  wire [24:0] sign_out_next = sign_out ^ (push0_weight ? entry_sign(push0_data) : '0) ^
      (push1_weight ? entry_sign(push1_data) : '0) ^ (dropped1 ? step_sign(drop_step0, 0) : '0) ^
      (dropped2 ? step_sign(drop_step0, 1) : '0) ^ (dropped3 ? step_sign(drop_step1, 0) : '0) ^
      (dropped4 ? step_sign(drop_step1, 1) : '0);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_in   <= '0;
      sign_out  <= '0;
      count_in  <= '0;
      count_out <= '0;
    end else begin
      sign_in   <= sign_in_next;
      sign_out  <= sign_out_next;
      count_in  <= count_in + in1 + in2 + in3 + in4;
      count_out <= count_out + push0_weight + push1_weight + dropped1 + dropped2 + dropped3 +
          dropped4;
    end
  end
  // A second step goes only behind a first one whose weights are all dropped
  a_take_behind_dead :
  assert property (drop_take1 |-> drop_take0 && !drop_step0[2] && (!drop_step0[S_WEIGHT1] || dropped1) &&
                   (!drop_step0[S_WEIGHT2] || dropped2));
  a_drop_count_kept :
  assert property (count_in == count_out + held);
  a_drop_sign_kept :
  assert property (sign_in == (sign_out ^ (held ? weight_sign(
      held_oc, held_ic, held_tap, held_value
  ) : '0)));
  a_held_live :
  assert property (held |-> !drop_dead[held_ic] || $past(drop_end));
  a_pushed_live :
  assert property (push1_weight |-> !drop_dead[push1_data[E_IC+:8]]);
  c_late_stall :
  cover property (late_stall);
  a_late_no_drop :
  assert property (ring_late[passes_reported%PASS_RING] |-> !dropped1 && !dropped2 && !dropped3 &&
                   !dropped4 && !wdec_drop_valid);
  // tv_loop counts on the token of a late pass coming three cycles after
  // the final mask at the earliest
  a_late_no_eop :
  assert property (term_take && wdec_term_eop |-> !ring_late[passes_ended%PASS_RING] &&
                   (!ring_was_late[passes_ended%PASS_RING] || cycles - ring_final_at[passes_ended%PASS_RING] >= 32'd3));

  // Stream checks, one for every decoded sparse first pass, in pass order.
  // Each must come before its pass's end-of-pass token is taken and carry
  // that token's error flag.
  localparam int unsigned CHECK_QUEUE = 4;
  logic [31:0] passes_started;
  logic [31:0] check_pass[CHECK_QUEUE];
  logic [2:0] check_count;
  logic ring_check_owed[PASS_RING];
  logic ring_check_seen[PASS_RING];
  logic ring_check_err[PASS_RING];
  wire [31:0] check_oldest = check_pass[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_started <= '0;
      check_count    <= '0;
    end else begin
      passes_started <= passes_started + pass_restart;
      if (pass_restart) begin
        ring_check_owed[passes_started%PASS_RING] <= check_start;
        ring_check_seen[passes_started%PASS_RING] <= 1'b0;
      end
      if (wdec_check_valid) begin
        ring_check_seen[check_oldest%PASS_RING] <= 1'b1;
        ring_check_err[check_oldest%PASS_RING]  <= wdec_check_err;
        for (int i = 0; i < CHECK_QUEUE - 1; i++) check_pass[i] <= check_pass[i+1];
      end
      if (pass_restart && check_start) check_pass[check_count-3'(wdec_check_valid)] <= passes_started;
      check_count <= check_count + 3'(pass_restart && check_start) - 3'(wdec_check_valid);
    end
  end

  a_check_owed :
  assert property (wdec_check_valid |-> check_count != '0);
  a_check_room :
  assert property (check_count < 3'(CHECK_QUEUE));
  a_check_before_eop :
  assert property (term_take && wdec_term_eop && ring_check_owed[passes_ended%PASS_RING] |->
                   ring_check_seen[passes_ended%PASS_RING]);
  a_check_err :
  assert property (term_take && wdec_term_eop && ring_check_owed[passes_ended%PASS_RING] |->
                   ring_check_err[passes_ended%PASS_RING] == wdec_term_err);
  a_check_err_only :
  assert property (wdec_check_err |-> wdec_check_valid);

  // An undecoded dead pass is never its layer's first and has no live channel
  a_skip_not_first :
  assert property (skip_start |-> !skip_first);
  a_skip_all_dead :
  assert property (skip_start |-> skip_live == '0);

  // Pairs
  c_pair :
  cover property (in1 && in2);
  c_queue_skip :
  cover property (queue_skip);
  c_pair_cut :
  cover property (issue && issue_alone_eof);
  c_pair_discard :
  cover property (oc_pair_discard);
  c_dead_pass :
  cover property (skip_start);

endmodule

bind tv_wdec tv_wdec_sva u_tv_wdec_sva (
    .*,
    .weight_push(push0_valid),
    .weight_room(unused_weight_room0),
    .word_push(u_fetch.return_main),
    .word_room(u_fetch.unused_push_ready),
    .pass_restart(restart),
    .check_start(!next_dense && next_layer_first),
    .grant_head(u_fetch.grant_head),
    .grant_main(u_fetch.grant_main),
    .push1_valid(push1_valid),
    .push0_data(push0_data),
    .push1_data(push1_data),
    .push1_room(unused_weight_room1),
    .skip_start(restart && next_skip),
    .skip_first(next_layer_first),
    .skip_live(next_live),
    .drop_take0(u_drop.take0),
    .drop_take1(u_drop.take1),
    .drop_step0(head0_data),
    .drop_step1(head1_data),
    .drop_end(u_drop.step_end),
    .held(u_drop.held),
    .held_value(u_drop.held_value),
    .held_oc(u_drop.held_oc),
    .held_ic(u_drop.held_ic),
    .held_tap(u_drop.held_tap),
    .issue(u_decode.issue),
    .issue_alone_eof(u_decode.step_eof && !u_decode.step_missing && u_decode.pair_fits),
    .oc_pair_discard(u_decode.oc_valid && u_decode.oc_pair && u_decode.first_stop),
    .late_stall(head0_valid && u_drop.unsure_0),
    .queue_skip(u_drop.take1),
    .queued_late(next_valid && next_late),
    .drop_rec_late(u_drop.rec_late),
    .drop_rec_head(u_drop.rec_head),
    .drop_rec_count(u_drop.rec_count)
);
