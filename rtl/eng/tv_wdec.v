// Weight decoder.
// tv_loop queues one pass request ahead of the running one. Each pass streams
// the layer's sparse weights from the bound slot, decodes up to two steps of
// it per cycle into weight positions and sends one CSD term per cycle, closed
// by an end-of-pass token. Decoded steps wait in a step queue, so the decoder
// runs ahead of a pass whose mask is still late. Weights of the input channels
// that the request's mask marks dead are dropped before they become terms, and
// a later pass of a layer with every channel dead is answered from the layer's
// first pass without decoding. Fully connected layers take the INT4 dense path, and INT8
// fully connected and GRU gate passes the INT8 dense path.
module tv_wdec (
    clk,
    rst_n,
    loop_pass_valid,
    wdec_pass_ready,
    loop_pass_kind,
    loop_pass_w_offset,
    loop_pass_w_bytes,
    loop_pass_taps,
    loop_pass_in_ch,
    loop_pass_out_ch,
    loop_pass_dead,
    loop_pass_first,
    loop_pass_w8,
    loop_pass_h_ch,
    loop_pass_dead_h,
    loop_pass_late,
    loop_mask_valid,
    loop_mask_final,
    loop_mask_dead,
    wdec_slot_req,
    wdec_slot_addr,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata,
    wdec_term_valid,
    loop_term_ready,
    wdec_term_eop,
    wdec_term_err,
    wdec_term_neg,
    wdec_term_shift,
    wdec_term_first,
    wdec_term_last,
    wdec_term_oc,
    wdec_term_ic,
    wdec_term_tap,
    wdec_term_empty,
    wdec_term_dense,
    wdec_term_lane_nz,
    wdec_term_lane_neg,
    wdec_term_lane_shift,
    wdec_term_h,
    wdec_drop_valid,
    wdec_drop_count,
    wdec_check_valid,
    wdec_check_err
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_pass_valid;
  output wire wdec_pass_ready;
  input wire [TV_KIND_W-1:0] loop_pass_kind;
  input wire [TV_BYTES_W-1:0] loop_pass_w_offset;
  input wire [TV_BYTES_W-1:0] loop_pass_w_bytes;
  input wire [TV_TAPS_W-1:0] loop_pass_taps;
  input wire [TV_CH_W-1:0] loop_pass_in_ch;
  input wire [TV_CH_W-1:0] loop_pass_out_ch;
  input wire [TV_CH_MAX-1:0] loop_pass_dead;
  input wire loop_pass_first;
  input wire loop_pass_w8;
  input wire [TV_GRU_H_W-1:0] loop_pass_h_ch;
  input wire [TV_GRU_H_MAX-1:0] loop_pass_dead_h;
  input wire loop_pass_late;
  input wire loop_mask_valid;
  input wire loop_mask_final;
  input wire [TV_CH_MAX-1:0] loop_mask_dead;
  output wire wdec_slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] wdec_slot_addr;
  input wire dma_slot_gnt;
  input wire dma_slot_rvalid;
  input wire [TV_SLOT_WORD_W-1:0] dma_slot_rdata;
  output wire wdec_term_valid;
  input wire loop_term_ready;
  output wire wdec_term_eop;
  output wire wdec_term_err;
  output wire wdec_term_neg;
  output wire [TV_DIGIT_SHIFT_W-1:0] wdec_term_shift;
  output wire wdec_term_first;
  output wire wdec_term_last;
  output wire [TV_CH_IDX_W-1:0] wdec_term_oc;
  output wire [TV_CH_IDX_W-1:0] wdec_term_ic;
  output wire [TV_TAPS_W-1:0] wdec_term_tap;
  output wire [TV_EMPTY_W-1:0] wdec_term_empty;
  output wire wdec_term_dense;
  output wire [TV_LANES-1:0] wdec_term_lane_nz;
  output wire [TV_LANES-1:0] wdec_term_lane_neg;
  output wire [TV_LANES*TV_LANE_SHIFT_W-1:0] wdec_term_lane_shift;
  output wire wdec_term_h;
  output reg wdec_drop_valid;
  output reg [TV_DROP_COUNT_W-1:0] wdec_drop_count;
  output reg wdec_check_valid;
  output reg wdec_check_err;

  // Queued pass
  reg next_valid;
  reg next_dense;
  reg next_w8;
  reg [TV_SLOT_ADDR_W-1:0] next_word;
  reg [TV_GRU_H_W-1:0] next_h_ch;
  reg [TV_GRU_H_MAX-1:0] next_dead_h;
  reg next_depthwise;
  reg [TV_WDEC_PTR_W-1:0] next_start;
  reg [TV_WDEC_PTR_W-1:0] next_end_ptr;
  reg next_no_bytes;
  reg [TV_TAPS_W-1:0] next_taps;
  reg [TV_CH_W-1:0] next_in_ch;
  reg [TV_CH_W-1:0] next_out_ch;
  reg [TV_CH_MAX-1:0] next_dead;
  reg [TV_CH_IDX_W-1:0] next_first;
  reg [TV_CH_IDX_W-1:0] next_last;
  reg next_layer_first;
  reg next_skip;
  reg next_late;

  wire accept = loop_pass_valid && !next_valid;
  wire unused_offset_top = loop_pass_w_offset[TV_BYTES_W-1];

  // Last stream byte, counted from the start of the first word
  wire [TV_BYTES_W:0] accept_last = {{(TV_BYTES_W - TV_WDEC_PTR_W + 1) {1'b0}}, loop_pass_w_offset[TV_WDEC_PTR_W-1:0]} +
      {1'b0, loop_pass_w_bytes} - 1'b1;
  wire accept_no_bytes = loop_pass_w_bytes == {TV_BYTES_W{1'b0}};
  wire [TV_WDEC_SPAN_W-1:0] accept_span = accept_last[TV_BYTES_W:TV_WDEC_PTR_W];
  wire [1:0] accept_head_count = accept_no_bytes ? 2'd0 : (accept_span == {TV_WDEC_SPAN_W{1'b0}}) ? 2'd1 : 2'd2;

  // Lowest and highest live input element, 0 when none is live
  wire [TV_CH_MAX-1:0] accept_live = ~loop_pass_dead & ~({TV_CH_MAX{1'b1}} << loop_pass_in_ch);
  reg [TV_CH_MAX-1:0] accept_live_reversed;
  wire accept_low_found;
  wire [TV_CH_IDX_W-1:0] accept_low;
  wire accept_high_found;
  wire [TV_CH_IDX_W-1:0] accept_high_reversed;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < TV_CH_MAX; bit_index = bit_index + 1) begin
      accept_live_reversed[bit_index] = accept_live[TV_CH_MAX-1-bit_index];
    end
  end

  tv_wdec_find #(
      .INDEX_W(TV_CH_IDX_W)
  ) u_low (
      .bits (accept_live),
      .found(accept_low_found),
      .index(accept_low)
  );

  tv_wdec_find #(
      .INDEX_W(TV_CH_IDX_W)
  ) u_high (
      .bits (accept_live_reversed),
      .found(accept_high_found),
      .index(accept_high_reversed)
  );

  // A sparse pass with no live input channel is not decoded, except the
  // first pass of its layer
  wire accept_skip = loop_pass_kind != TV_KIND_FC && !loop_pass_w8 && !loop_pass_first && !loop_pass_late &&
      !accept_low_found;
  wire accept_int4_dense = loop_pass_kind == TV_KIND_FC && !loop_pass_w8;

  wire [TV_CH_IDX_W-1:0] accept_first = accept_low_found ? accept_low : {TV_CH_IDX_W{1'b0}};
  wire [TV_CH_IDX_W-1:0] accept_last_elem = accept_high_found ? ~accept_high_reversed : {TV_CH_IDX_W{1'b0}};

  wire unused_weight_room0;
  wire unused_weight_room1;
  wire unused_first_nz;
  wire head_ready;
  wire restart;

  assign wdec_pass_ready = !next_valid;

  // A late mask belongs to the oldest pass that owes one. Once decoding has
  // started, that pass has its record in the drop stage. A mask that is not
  // final only clears bits of channels found live.
  wire record_late_any;
  wire mask_to_records = loop_mask_valid && record_late_any;
  wire mask_to_next = loop_mask_valid && !record_late_any;

  // Mask of the queued pass as it restarts, with a late mask of that cycle
  wire [TV_CH_MAX-1:0] start_dead = mask_to_next ? loop_mask_dead : next_dead;
  wire start_late = mask_to_next ? !loop_mask_final : next_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid       <= 1'b0;
      next_dense       <= 1'b0;
      next_w8          <= 1'b0;
      next_word        <= {TV_SLOT_ADDR_W{1'b0}};
      next_h_ch        <= {TV_GRU_H_W{1'b0}};
      next_dead_h      <= {TV_GRU_H_MAX{1'b0}};
      next_depthwise   <= 1'b0;
      next_start       <= {TV_WDEC_PTR_W{1'b0}};
      next_end_ptr     <= {TV_WDEC_PTR_W{1'b0}};
      next_no_bytes    <= 1'b0;
      next_taps        <= {TV_TAPS_W{1'b0}};
      next_in_ch       <= {TV_CH_W{1'b0}};
      next_out_ch      <= {TV_CH_W{1'b0}};
      next_dead        <= {TV_CH_MAX{1'b0}};
      next_first       <= {TV_CH_IDX_W{1'b0}};
      next_last        <= {TV_CH_IDX_W{1'b0}};
      next_layer_first <= 1'b0;
      next_skip        <= 1'b0;
      next_late        <= 1'b0;
    end else if (accept) begin
      next_valid       <= 1'b1;
      next_dense       <= accept_int4_dense || loop_pass_w8;
      next_w8          <= loop_pass_w8;
      next_word        <= loop_pass_w_offset[TV_SLOT_ADDR_W+4:5];
      next_h_ch        <= loop_pass_h_ch;
      next_dead_h      <= loop_pass_dead_h;
      next_depthwise   <= loop_pass_kind == TV_KIND_DWCONV;
      next_start       <= loop_pass_w_offset[TV_WDEC_PTR_W-1:0];
      next_end_ptr     <= accept_last[TV_WDEC_PTR_W-1:0];
      next_no_bytes    <= accept_no_bytes || accept_skip;
      next_taps        <= loop_pass_taps;
      next_in_ch       <= loop_pass_in_ch;
      next_out_ch      <= loop_pass_out_ch;
      next_dead        <= loop_pass_dead;
      next_first       <= accept_first;
      next_last        <= accept_last_elem;
      next_layer_first <= loop_pass_first;
      next_skip        <= accept_skip;
      next_late        <= loop_pass_late;
    end else begin
      if (restart) begin
        next_valid <= 1'b0;
      end
      if (mask_to_next) begin
        next_dead <= loop_mask_dead;
        next_late <= !loop_mask_final;
      end
    end
  end

  wire [TV_CH_W-1:0] next_out_ch_last = next_out_ch - 1'b1;
  wire [TV_WDEC_GROUP_W-1:0] next_group_last = next_out_ch_last[TV_CH_IDX_W-1-:TV_WDEC_GROUP_W];
  wire [TV_CH_MAX-1:0] next_live = ~next_dead & ~({TV_CH_MAX{1'b1}} << next_in_ch);
  wire [TV_GRU_H_MAX-1:0] next_live_h = ~next_dead_h & ~({TV_GRU_H_MAX{1'b1}} << next_h_ch);
  wire unused_out_ch_last = ^{next_out_ch_last[TV_CH_W-1], next_out_ch_last[TV_CH_IDX_W-TV_WDEC_GROUP_W-1:0]};

  // Running pass
  reg cur_active;
  reg cur_layer_first;
  reg cur_dense;
  reg cur_w8;
  reg [TV_CH_MAX-1:0] cur_dead;
  reg [TV_CH_IDX_W-1:0] cur_first;
  reg [TV_CH_IDX_W-1:0] cur_last;
  reg [TV_CH_W-1:0] cur_in_ch;
  reg [TV_WDEC_GROUP_W-1:0] cur_group_last;
  wire sparse_end;
  wire sparse_err;
  wire decode_idle;
  wire record_room;
  wire record_empty;
  wire queue_empty;
  wire drop_busy;
  wire sparse_idle = decode_idle && queue_empty && !drop_busy && record_empty;
  wire dense_done;
  wire dense8_done;
  wire out_idle;

  // A dense pass hands over in the cycle its EOP is taken. The term port
  // still shows that EOP, and the dense path keeps nothing else of the pass.
  wire cur_free = !cur_active || dense_done || dense8_done;
  wire quiet = sparse_idle && out_idle && cur_free;

  // A sparse pass restarts once the previous pass has left the digit stages
  // and the drop stage has a record free for it
  assign restart = next_valid && head_ready && cur_free && (next_dense || record_room) &&
      (!(next_dense || cur_dense) || quiet);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_active      <= 1'b0;
      cur_layer_first <= 1'b0;
      cur_dense       <= 1'b0;
      cur_w8          <= 1'b0;
      cur_dead        <= {TV_CH_MAX{1'b0}};
      cur_first       <= {TV_CH_IDX_W{1'b0}};
      cur_last        <= {TV_CH_IDX_W{1'b0}};
      cur_in_ch       <= {TV_CH_W{1'b0}};
      cur_group_last  <= {TV_WDEC_GROUP_W{1'b0}};
    end else if (restart) begin
      cur_active      <= 1'b1;
      cur_layer_first <= next_layer_first;
      cur_dense       <= next_dense;
      cur_w8          <= next_w8;
      cur_dead        <= start_dead;
      cur_first       <= next_first;
      cur_last        <= next_last;
      cur_in_ch       <= next_in_ch;
      cur_group_last  <= next_group_last;
    end else if (sparse_end || dense_done || dense8_done) begin
      cur_active <= 1'b0;
    end
  end

  wire [TV_CH_MAX-1:0] cur_live = ~cur_dead & ~({TV_CH_MAX{1'b1}} << cur_in_ch);

  // Slot words
  wire [TV_SLOT_WORD_W-1:0] win_word0;
  wire [TV_SLOT_WORD_W-1:0] win_word1;
  wire win_valid0;
  wire win_valid1;
  wire win_last0;
  wire win_last1;
  wire sparse_pop;
  wire dense_pop;
  wire fetch_req;
  wire [TV_SLOT_ADDR_W-1:0] fetch_addr;

  tv_wdec_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_start     (accept),
      .head_word      (loop_pass_w_offset[TV_SLOT_ADDR_W+4:5]),
      .head_count     ((accept_skip || loop_pass_w8) ? 2'd0 : accept_head_count),
      .head_span      (accept_span),
      .head_dense     (accept_int4_dense),
      .head_first     (accept_first),
      .head_ready     (head_ready),
      .next_live      (next_live),
      .next_first     (next_first),
      .next_last      (next_last),
      .next_in_ch     (next_in_ch),
      .next_group_last(next_group_last),
      .cur_live       (cur_live),
      .cur_first      (cur_first),
      .cur_last       (cur_last),
      .cur_in_ch      (cur_in_ch),
      .cur_group_last (cur_group_last),
      .restart        (restart),
      .main_stop      (sparse_end | dense_done),
      .win_word0      (win_word0),
      .win_word1      (win_word1),
      .win_valid0     (win_valid0),
      .win_valid1     (win_valid1),
      .win_last0      (win_last0),
      .win_last1      (win_last1),
      .win_pop        (sparse_pop | dense_pop),
      .wdec_slot_req  (fetch_req),
      .wdec_slot_addr (fetch_addr),
      .dma_slot_gnt   (dma_slot_gnt),
      .dma_slot_rvalid(dma_slot_rvalid),
      .dma_slot_rdata (dma_slot_rdata)
  );

  // Sparse decoder, step queue and drop stage
  wire [TV_WDEC_TFIFO_ADDR_W:0] fifo_level;
  wire [TV_WDEC_SQ_LEVEL_W-1:0] queue_level;
  wire step_valid;
  wire [TV_WDEC_S_W-1:0] step_data;
  wire head0_valid;
  wire [TV_WDEC_S_W-1:0] head0_data;
  wire head1_valid;
  wire [TV_WDEC_S_W-1:0] head1_data;
  wire [1:0] take;
  wire push0_valid;
  wire [TV_WDEC_E_W-1:0] push0_data;
  wire push1_valid;
  wire [TV_WDEC_E_W-1:0] push1_data;
  wire sparse_report;
  wire [TV_DROP_COUNT_W-1:0] sparse_dropped;

  tv_wdec_decode u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart && !next_dense),
      .start_ptr     (next_start),
      .next_end_ptr  (next_end_ptr),
      .next_no_bytes (next_no_bytes),
      .next_taps     (next_taps),
      .next_in_ch    (next_in_ch),
      .next_out_ch   (next_out_ch),
      .next_depthwise(next_depthwise),
      .active        (cur_active && !cur_dense),
      .pass_end      (sparse_end),
      .pass_err      (sparse_err),
      .idle          (decode_idle),
      .win_word0     (win_word0),
      .win_word1     (win_word1),
      .win_valid0    (win_valid0),
      .win_valid1    (win_valid1),
      .win_last0     (win_last0),
      .win_last1     (win_last1),
      .win_pop       (sparse_pop),
      .queue_level   (queue_level),
      .step_valid    (step_valid),
      .step_data     (step_data)
  );

  tv_wdec_steps u_steps (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (step_valid),
      .push_data  (step_data),
      .take       (take),
      .head0_valid(head0_valid),
      .head0_data (head0_data),
      .head1_valid(head1_valid),
      .head1_data (head1_data),
      .level      (queue_level)
  );

  assign queue_empty = queue_level == {TV_WDEC_SQ_LEVEL_W{1'b0}};

  tv_wdec_drop u_drop (
      .clk            (clk),
      .rst_n          (rst_n),
      .record_push    (restart && !next_dense),
      .record_dead    (start_dead),
      .record_late    (start_late),
      .record_out_ch  (next_out_ch),
      .record_first   (next_layer_first),
      .record_skip    (next_skip),
      .record_room    (record_room),
      .record_late_any(record_late_any),
      .record_empty   (record_empty),
      .mask_valid     (mask_to_records),
      .mask_final     (loop_mask_final),
      .mask_dead      (loop_mask_dead),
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
      .busy           (drop_busy),
      .report         (sparse_report),
      .report_count   (sparse_dropped)
  );

  // Weight FIFO and digit sequencing
  wire entry_valid;
  wire entry_pop;
  wire [TV_WDEC_E_W-1:0] entry;

  tv_fifo_2w #(
      .WIDTH (TV_WDEC_E_W),
      .DEPTH (TV_WDEC_TFIFO_DEPTH),
      .ADDR_W(TV_WDEC_TFIFO_ADDR_W)
  ) u_weights (
      .clk        (clk),
      .rst_n      (rst_n),
      .push0_valid(push0_valid),
      .push0_ready(unused_weight_room0),
      .push0_data (push0_data),
      .push1_valid(push1_valid),
      .push1_ready(unused_weight_room1),
      .push1_data (push1_data),
      .pop_valid  (entry_valid),
      .pop_ready  (entry_pop),
      .pop_data   (entry),
      .level      (fifo_level)
  );

  wire entry_weight = entry[TV_WDEC_E_WEIGHT];
  wire entry_eop = entry[TV_WDEC_E_EOP];
  wire first_neg;
  wire [TV_DIGIT_SHIFT_W-1:0] first_shift;
  wire second_nz;
  wire second_neg;
  wire [TV_DIGIT_SHIFT_W-1:0] second_shift;

  tv_wdec_csd u_csd (
      .value       (entry[TV_WDEC_E_VALUE+:4]),
      .first_nz    (unused_first_nz),
      .first_neg   (first_neg),
      .first_shift (first_shift),
      .second_nz   (second_nz),
      .second_neg  (second_neg),
      .second_shift(second_shift)
  );

  // Digit phase of the head entry
  localparam [1:0] PHASE_FIRST = 2'd0;
  localparam [1:0] PHASE_SECOND = 2'd1;
  localparam [1:0] PHASE_EOP = 2'd2;

  reg [1:0] phase;
  wire [1:0] head_phase = (!entry_weight && phase == PHASE_FIRST) ? PHASE_EOP : phase;
  wire sparse_valid = entry_valid && !cur_dense;
  wire sparse_fire = sparse_valid && loop_term_ready;
  wire digit_last = (head_phase == PHASE_SECOND) || !second_nz;
  wire [1:0] after_digit = !digit_last ? PHASE_SECOND : entry_eop ? PHASE_EOP : PHASE_FIRST;
  wire [1:0] phase_next = (head_phase == PHASE_EOP) ? PHASE_FIRST : after_digit;

  assign entry_pop = sparse_fire && (phase_next == PHASE_FIRST);
  assign out_idle  = !entry_valid && (phase == PHASE_FIRST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_FIRST;
    end else if (sparse_fire) begin
      phase <= phase_next;
    end
  end

  wire sparse_eop = head_phase == PHASE_EOP;
  wire sparse_neg = (head_phase == PHASE_SECOND) ? second_neg : first_neg;
  wire [TV_DIGIT_SHIFT_W-1:0] sparse_shift = (head_phase == PHASE_SECOND) ? second_shift : first_shift;
  wire sparse_first = (head_phase == PHASE_FIRST) && entry[TV_WDEC_E_FIRST];
  wire sparse_last = !sparse_eop && digit_last && entry[TV_WDEC_E_LAST];
  wire [TV_EMPTY_W-1:0] sparse_empty = sparse_eop ? entry[TV_WDEC_E_EOP_EMPTY+:TV_EMPTY_W] :
      entry[TV_WDEC_E_EMPTY+:TV_EMPTY_W];

  // Dense path
  wire [TV_DROP_COUNT_W-1:0] dense_dropped;
  wire dense_valid;
  wire dense_eop;
  wire dense_first;
  wire dense_last;
  wire [TV_CH_IDX_W-1:0] dense_oc;
  wire [TV_CH_IDX_W-1:0] dense_ic;
  wire [TV_LANES-1:0] dense_lane_nz;
  wire [TV_LANES-1:0] dense_lane_neg;
  wire [TV_LANES*TV_LANE_SHIFT_W-1:0] dense_lane_shift;

  tv_wdec_dense u_dense (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (restart && next_dense && !next_w8),
      .next_in_ch     (next_in_ch),
      .next_out_ch    (next_out_ch),
      .next_first     (next_first),
      .next_last      (next_last),
      .live           (cur_live),
      .active         (cur_active && cur_dense && !cur_w8),
      .win_word0      (win_word0),
      .win_valid0     (win_valid0),
      .win_pop        (dense_pop),
      .done           (dense_done),
      .dropped        (dense_dropped),
      .term_valid     (dense_valid),
      .term_ready     (loop_term_ready),
      .term_eop       (dense_eop),
      .term_first     (dense_first),
      .term_last      (dense_last),
      .term_oc        (dense_oc),
      .term_ic        (dense_ic),
      .term_lane_nz   (dense_lane_nz),
      .term_lane_neg  (dense_lane_neg),
      .term_lane_shift(dense_lane_shift)
  );

  // INT8 dense path. It reads the slot only when the fetch leaves the port
  // free, which is always the case while an INT8 pass runs.
  wire dense8_req;
  wire [TV_SLOT_ADDR_W-1:0] dense8_addr;
  wire [TV_DROP_COUNT_W-1:0] dense8_dropped;
  wire dense8_valid;
  wire dense8_eop;
  wire dense8_first;
  wire dense8_last;
  wire [TV_CH_IDX_W-1:0] dense8_oc;
  wire [TV_CH_IDX_W-1:0] dense8_ic;
  wire dense8_h;
  wire [TV_LANES-1:0] dense8_lane_nz;
  wire [TV_LANES-1:0] dense8_lane_neg;
  wire [TV_LANES*TV_LANE_SHIFT_W-1:0] dense8_lane_shift;

  tv_wdec_dense8 u_dense8 (
      .clk            (clk),
      .rst_n          (rst_n),
      .queued         (next_valid && next_w8),
      .queued_word    (next_word),
      .queued_in_ch   (next_in_ch),
      .queued_h_ch    (next_h_ch),
      .queued_out_ch  (next_out_ch),
      .queued_live_x  (next_live),
      .queued_live_h  (next_live_h),
      .restart        (restart && next_w8),
      .active         (cur_active && cur_w8),
      .slot_req       (dense8_req),
      .slot_addr      (dense8_addr),
      .slot_gnt       (dma_slot_gnt && !fetch_req),
      .slot_rvalid    (dma_slot_rvalid),
      .slot_rdata     (dma_slot_rdata),
      .done           (dense8_done),
      .dropped        (dense8_dropped),
      .term_valid     (dense8_valid),
      .term_ready     (loop_term_ready),
      .term_eop       (dense8_eop),
      .term_first     (dense8_first),
      .term_last      (dense8_last),
      .term_oc        (dense8_oc),
      .term_ic        (dense8_ic),
      .term_h         (dense8_h),
      .term_lane_nz   (dense8_lane_nz),
      .term_lane_neg  (dense8_lane_neg),
      .term_lane_shift(dense8_lane_shift)
  );

  assign wdec_slot_req = fetch_req || dense8_req;
  assign wdec_slot_addr = fetch_req ? fetch_addr : dense8_addr;

  // Term port
  assign wdec_term_valid = cur_w8 ? dense8_valid : cur_dense ? dense_valid : sparse_valid;
  assign wdec_term_eop = cur_w8 ? dense8_eop : cur_dense ? dense_eop : sparse_eop;
  assign wdec_term_err = !cur_dense && sparse_eop && entry[TV_WDEC_E_ERR];
  assign wdec_term_neg = !cur_dense && !sparse_eop && sparse_neg;
  assign wdec_term_shift = (cur_dense || sparse_eop) ? {TV_DIGIT_SHIFT_W{1'b0}} : sparse_shift;
  assign wdec_term_first = cur_w8 ? dense8_first : cur_dense ? dense_first : sparse_first;
  assign wdec_term_last = cur_w8 ? dense8_last : cur_dense ? dense_last : sparse_last;
  assign wdec_term_oc = cur_w8 ? dense8_oc : cur_dense ? dense_oc : sparse_eop ? {TV_CH_IDX_W{1'b0}} :
      entry[TV_WDEC_E_OC+:TV_CH_IDX_W];
  assign wdec_term_ic = cur_w8 ? dense8_ic : cur_dense ? dense_ic : sparse_eop ? {TV_CH_IDX_W{1'b0}} :
      entry[TV_WDEC_E_IC+:TV_CH_IDX_W];
  assign wdec_term_tap = (cur_dense || sparse_eop) ? {TV_TAPS_W{1'b0}} : entry[TV_WDEC_E_TAP+:TV_TAPS_W];
  assign wdec_term_empty = cur_dense ? {TV_EMPTY_W{1'b0}} : sparse_empty;
  assign wdec_term_dense = cur_w8 ? !dense8_eop : cur_dense && !dense_eop;
  assign wdec_term_lane_nz = cur_w8 ? dense8_lane_nz : cur_dense ? dense_lane_nz : {TV_LANES{1'b0}};
  assign wdec_term_lane_neg = cur_w8 ? dense8_lane_neg : cur_dense ? dense_lane_neg : {TV_LANES{1'b0}};
  assign wdec_term_lane_shift = cur_w8 ? dense8_lane_shift : cur_dense ? dense_lane_shift :
      {(TV_LANES * TV_LANE_SHIFT_W) {1'b0}};
  assign wdec_term_h = cur_w8 && dense8_h;

  // Drop report, one per pass. A sparse pass reports as its end-of-pass token
  // enters the weight FIFO, a dense pass of either width right after its
  // token is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdec_drop_valid <= 1'b0;
      wdec_drop_count <= {TV_DROP_COUNT_W{1'b0}};
    end else begin
      wdec_drop_valid <= sparse_report || dense_done || dense8_done;
      if (sparse_report) begin
        wdec_drop_count <= sparse_dropped;
      end else if (dense_done) begin
        wdec_drop_count <= dense_dropped;
      end else if (dense8_done) begin
        wdec_drop_count <= dense8_dropped;
      end
    end
  end

  // Stream check of a layer, as soon as its first pass has left the digit
  // stages. Every later pass fails at the same entry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdec_check_valid <= 1'b0;
      wdec_check_err   <= 1'b0;
    end else begin
      wdec_check_valid <= sparse_end && cur_layer_first;
      wdec_check_err   <= sparse_end && cur_layer_first && sparse_err;
    end
  end

endmodule
