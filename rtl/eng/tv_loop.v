// Layer loop sequencer.
// tv_loop keeps the running layer and two layers ahead. For convolutions it
// asks tv_wdec for one pass per output tile (a segment line in streaming
// models) and tracks which tile the term stream is on, for pooling it makes
// the +1 terms itself, walking the ring slots for TPOOL, and every term or
// end-of-pass token then goes through the address pipeline as one read. Each
// layer reports once whether its weight stream decoded cleanly, as soon as
// tv_wdec has decoded its first pass and the layers before it have reported.
// A GRU layer runs its own state pass and then four gate passes
// (tv_loop_gru).
module tv_loop (
    clk,
    rst_n,
    sched_lcfg_valid,
    loop_lcfg_ready,
    loop_layer_next,
    sched_lcfg_kind,
    sched_lcfg_kh,
    sched_lcfg_kw,
    sched_lcfg_sy2,
    sched_lcfg_sx2,
    sched_lcfg_pad_y,
    sched_lcfg_pad_x,
    sched_lcfg_in_ch,
    sched_lcfg_out_ch,
    sched_lcfg_w_offset,
    sched_lcfg_w_bytes,
    sched_lcfg_in_buf,
    sched_lcfg_in_ly,
    sched_lcfg_in_lx,
    sched_lcfg_out_ly,
    sched_lcfg_out_lx,
    sched_lcfg_sub_rows,
    sched_lcfg_pitch_log2,
    sched_lcfg_sub_words,
    sched_lcfg_in_plane_words,
    sched_lcfg_out_plane_words,
    sched_lcfg_in_vector,
    sched_lcfg_stream,
    sched_lcfg_in_base,
    sched_lcfg_tap_base,
    sched_lcfg_tap_live,
    sched_lcfg_ring_slot,
    sched_lcfg_ring_depth,
    sched_lcfg_ring_words,
    sched_lcfg_ring_steps,
    sched_lcfg_ring_top,
    sched_lcfg_tpool_n,
    sched_lcfg_in_bitmap,
    sched_lcfg_step_words,
    sched_lcfg_first,
    sched_lcfg_w8,
    sched_lcfg_h_base,
    sched_lcfg_h_live,
    sched_rd_wm_tiles,
    sched_rd_wm_all,
    sched_zero_skip,
    loop_mb_layer_next,
    sched_mb_wm_tiles,
    sched_mb_wm_all,
    loop_zf_buf,
    loop_zf_word,
    act_zf_flags,
    loop_zb_valid,
    act_zb_ready,
    loop_zb_buf,
    loop_zb_word,
    act_zb_valid,
    act_zb_zero,
    act_zb_bits,
    post_step_zero,
    sched_copy_zero,
    loop_stream_done,
    loop_stream_err,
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
    wdec_term_valid,
    loop_term_ready,
    wdec_term_eop,
    wdec_check_valid,
    wdec_check_err,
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
    col_stall,
    loop_rd_valid,
    act_rd_ready,
    loop_rd_buf,
    loop_rd_word,
    loop_rd_offset,
    loop_rd_mask,
    loop_rd_bcast,
    loop_rd_tag
);

  `include "tv_defs.vh"
  `include "tv_loop_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_lcfg_valid;
  output wire loop_lcfg_ready;
  output wire loop_layer_next;
  input wire [TV_KIND_W-1:0] sched_lcfg_kind;
  input wire [TV_K_W-1:0] sched_lcfg_kh;
  input wire [TV_K_W-1:0] sched_lcfg_kw;
  input wire sched_lcfg_sy2;
  input wire sched_lcfg_sx2;
  input wire [TV_PAD_W-1:0] sched_lcfg_pad_y;
  input wire [TV_PAD_W-1:0] sched_lcfg_pad_x;
  input wire [TV_CH_W-1:0] sched_lcfg_in_ch;
  input wire [TV_CH_W-1:0] sched_lcfg_out_ch;
  input wire [TV_BYTES_W-1:0] sched_lcfg_w_offset;
  input wire [TV_BYTES_W-1:0] sched_lcfg_w_bytes;
  input wire sched_lcfg_in_buf;
  input wire [TV_LEVEL_W-1:0] sched_lcfg_in_ly;
  input wire [TV_LEVEL_W-1:0] sched_lcfg_in_lx;
  input wire [TV_LEVEL_W-1:0] sched_lcfg_out_ly;
  input wire [TV_LEVEL_W-1:0] sched_lcfg_out_lx;
  input wire [TV_SUBROWS_W-1:0] sched_lcfg_sub_rows;
  input wire [TV_PITCH_LOG2_W-1:0] sched_lcfg_pitch_log2;
  input wire [TV_SUBWORDS_W-1:0] sched_lcfg_sub_words;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_in_plane_words;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_out_plane_words;
  input wire sched_lcfg_in_vector;
  input wire sched_lcfg_stream;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_in_base;
  input wire [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] sched_lcfg_tap_base;
  input wire [TV_STREAM_TAPS-1:0] sched_lcfg_tap_live;
  input wire [TV_RING_SLOT_W-1:0] sched_lcfg_ring_slot;
  input wire [TV_RING_DEPTH_W-1:0] sched_lcfg_ring_depth;
  input wire [TV_RING_WORDS_W-1:0] sched_lcfg_ring_words;
  input wire [TV_RING_DEPTH_W-1:0] sched_lcfg_ring_steps;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_ring_top;
  input wire [TV_TPOOL_N_W-1:0] sched_lcfg_tpool_n;
  input wire sched_lcfg_in_bitmap;
  input wire [TV_RING_WORDS_W-1:0] sched_lcfg_step_words;
  input wire sched_lcfg_first;
  input wire sched_lcfg_w8;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_h_base;
  input wire sched_lcfg_h_live;
  input wire [TV_TILE_W-1:0] sched_rd_wm_tiles;
  input wire sched_rd_wm_all;
  input wire sched_zero_skip;
  output wire loop_mb_layer_next;
  input wire [TV_TILE_W-1:0] sched_mb_wm_tiles;
  input wire sched_mb_wm_all;
  output wire loop_zf_buf;
  output wire [TV_ACT_ADDR_W-1:0] loop_zf_word;
  input wire [TV_LANES-1:0] act_zf_flags;
  output wire loop_zb_valid;
  input wire act_zb_ready;
  output wire loop_zb_buf;
  output wire [TV_ACT_ADDR_W-1:0] loop_zb_word;
  input wire act_zb_valid;
  input wire [TV_LANES-1:0] act_zb_zero;
  input wire [TV_CH_MAX-1:0] act_zb_bits;
  input wire [TV_CH_MAX-1:0] post_step_zero;
  input wire sched_copy_zero;
  output wire loop_stream_done;
  output wire loop_stream_err;
  output wire loop_pass_valid;
  input wire wdec_pass_ready;
  output wire [TV_KIND_W-1:0] loop_pass_kind;
  output wire [TV_BYTES_W-1:0] loop_pass_w_offset;
  output wire [TV_BYTES_W-1:0] loop_pass_w_bytes;
  output wire [TV_TAPS_W-1:0] loop_pass_taps;
  output wire [TV_CH_W-1:0] loop_pass_in_ch;
  output wire [TV_CH_W-1:0] loop_pass_out_ch;
  output wire [TV_LOOP_DEAD_W-1:0] loop_pass_dead;
  output wire loop_pass_first;
  output wire loop_pass_w8;
  output wire [TV_GRU_H_W-1:0] loop_pass_h_ch;
  output wire [TV_GRU_H_MAX-1:0] loop_pass_dead_h;
  output wire loop_pass_late;
  output wire loop_mask_valid;
  output wire loop_mask_final;
  output wire [TV_LOOP_DEAD_W-1:0] loop_mask_dead;
  input wire wdec_term_valid;
  output wire loop_term_ready;
  input wire wdec_term_eop;
  input wire wdec_check_valid;
  input wire wdec_check_err;
  input wire wdec_term_neg;
  input wire [TV_DIGIT_SHIFT_W-1:0] wdec_term_shift;
  input wire wdec_term_first;
  input wire wdec_term_last;
  input wire [TV_CH_IDX_W-1:0] wdec_term_oc;
  input wire [TV_CH_IDX_W-1:0] wdec_term_ic;
  input wire [TV_TAPS_W-1:0] wdec_term_tap;
  input wire [TV_EMPTY_W-1:0] wdec_term_empty;
  input wire wdec_term_dense;
  input wire [TV_LANES-1:0] wdec_term_lane_nz;
  input wire [TV_LANES-1:0] wdec_term_lane_neg;
  input wire [TV_LANES*TV_LANE_SHIFT_W-1:0] wdec_term_lane_shift;
  input wire wdec_term_h;
  input wire col_stall;
  output wire loop_rd_valid;
  input wire act_rd_ready;
  output wire loop_rd_buf;
  output wire [TV_ACT_ADDR_W-1:0] loop_rd_word;
  output wire [TV_OFFSET_W-1:0] loop_rd_offset;
  output wire [TV_LANES-1:0] loop_rd_mask;
  output wire loop_rd_bcast;
  output wire [TV_TAG_W-1:0] loop_rd_tag;

  // Derived fields of an incoming layer
  wire [TV_TAPS_W-1:0] new_kw = {{(TV_TAPS_W - TV_K_W) {1'b0}}, sched_lcfg_kw};
  wire [TV_TAPS_W-1:0] new_taps = sched_lcfg_kh * sched_lcfg_kw;
  wire [11:0] new_sub_bytes = {6'd0, sched_lcfg_sub_rows} << sched_lcfg_pitch_log2;
  wire [11:0] new_tail_wide = new_sub_bytes - {sched_lcfg_sub_words - 1'b1, 6'd0};
  wire [TV_TAPS_W-1:0] new_kw2 = new_kw << 1;
  wire [TV_TAPS_W-1:0] new_kw3 = (new_kw << 1) + new_kw;
  wire [TV_TAPS_W-1:0] new_kw4 = new_kw << 2;
  wire unused_new = ^{new_tail_wide[11:TV_LOOP_TAIL_W], new_kw2[TV_TAPS_W-1], new_kw3[TV_TAPS_W-1]};

  // TPOOL masks the channels past IN_CH in the last word of the vector, and
  // a GRU the lanes from H up
  wire new_tpool = sched_lcfg_kind == TV_KIND_TPOOL;
  wire new_gru = sched_lcfg_kind == TV_KIND_GRU;
  wire [TV_CH_W-1:0] new_in_ch_last = (new_gru ? sched_lcfg_out_ch : sched_lcfg_in_ch) - 1'b1;
  wire [TV_LOOP_TAIL_W-1:0] new_vector_tail = {
    {(TV_LOOP_TAIL_W - TV_OFFSET_W) {1'b0}}, new_in_ch_last[TV_OFFSET_W-1:0]
  } + 1'b1;
  wire unused_new_in_ch_last = ^new_in_ch_last[TV_CH_W-1:TV_OFFSET_W];

  // Segment size in bytes, IN_CH x R0 with R0 = 5 << row_shift. The top bit
  // of R0 is bit row_shift + 2, and the highest one set wins.
  reg [TV_LOOP_ROW_SHIFT_W-1:0] new_row_shift;
  integer shift;

  always @(*) begin
    new_row_shift = {TV_LOOP_ROW_SHIFT_W{1'b0}};
    for (shift = 1; shift < (1 << TV_LOOP_ROW_SHIFT_W); shift = shift + 1) begin
      if (sched_lcfg_sub_rows[shift+2]) begin
        new_row_shift = shift[TV_LOOP_ROW_SHIFT_W-1:0];
      end
    end
  end

  wire [TV_LOOP_SEG_BYTES_W-1:0] new_in_ch_wide = {
    {(TV_LOOP_SEG_BYTES_W - TV_CH_W) {1'b0}}, sched_lcfg_in_ch
  };
  wire [TV_LOOP_SEG_BYTES_W-1:0] new_seg_bytes = ((new_in_ch_wide << 2) + new_in_ch_wide) << new_row_shift;

  wire [TV_LOOP_SPAN_W-1:0] new_span;
  wire [TV_LOOP_NX_SPAN_W-1:0] new_nx_span;
  reg [TV_LC_W-1:0] new_cfg;

  always @(*) begin
    new_cfg = {TV_LC_W{1'b0}};
    new_cfg[TV_LC_KIND+:TV_KIND_W] = sched_lcfg_kind;
    new_cfg[TV_LC_KW+:TV_K_W] = sched_lcfg_kw;
    new_cfg[TV_LC_SY2] = sched_lcfg_sy2;
    new_cfg[TV_LC_SX2] = sched_lcfg_sx2;
    new_cfg[TV_LC_PADY+:TV_PAD_W] = sched_lcfg_pad_y;
    new_cfg[TV_LC_PADX+:TV_PAD_W] = sched_lcfg_pad_x;
    new_cfg[TV_LC_INCH+:TV_CH_W] = sched_lcfg_in_ch;
    new_cfg[TV_LC_OUTCH+:TV_CH_W] = sched_lcfg_out_ch;
    new_cfg[TV_LC_WOFF+:TV_BYTES_W] = sched_lcfg_w_offset;
    new_cfg[TV_LC_INBUF] = sched_lcfg_in_buf;
    new_cfg[TV_LC_INLY+:TV_LEVEL_W] = sched_lcfg_in_ly;
    new_cfg[TV_LC_INLX+:TV_LEVEL_W] = sched_lcfg_in_lx;
    new_cfg[TV_LC_OUTLY+:TV_LEVEL_W] = sched_lcfg_out_ly;
    new_cfg[TV_LC_OUTLX+:TV_LEVEL_W] = sched_lcfg_out_lx;
    new_cfg[TV_LC_SUBROWS+:TV_SUBROWS_W] = sched_lcfg_sub_rows;
    new_cfg[TV_LC_PITCH+:TV_PITCH_LOG2_W] = sched_lcfg_pitch_log2;
    new_cfg[TV_LC_SUBWORDS+:TV_SUBWORDS_W] = sched_lcfg_sub_words;
    new_cfg[TV_LC_INPW+:TV_ACT_ADDR_W] = sched_lcfg_in_plane_words;
    new_cfg[TV_LC_OUTPW+:TV_ACT_ADDR_W] = sched_lcfg_out_plane_words;
    new_cfg[TV_LC_INVEC] = sched_lcfg_in_vector;
    new_cfg[TV_LC_TAPS+:TV_TAPS_W] = new_taps;
    new_cfg[TV_LC_TAIL+:TV_LOOP_TAIL_W] = (new_tpool || new_gru) ? new_vector_tail : new_tail_wide[TV_LOOP_TAIL_W-1:0];
    new_cfg[TV_LC_KW2+:4] = new_kw2[3:0];
    new_cfg[TV_LC_KW3+:4] = new_kw3[3:0];
    new_cfg[TV_LC_KW4+:TV_TAPS_W] = new_kw4;
    new_cfg[TV_LC_WBYTES+:TV_BYTES_W] = sched_lcfg_w_bytes;
    new_cfg[TV_LC_STREAM] = sched_lcfg_stream;
    new_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W] = sched_lcfg_in_base;
    new_cfg[TV_LC_TAPBASE+:TV_STREAM_TAPS*TV_ACT_ADDR_W] = sched_lcfg_tap_base;
    new_cfg[TV_LC_TAPLIVE+:TV_STREAM_TAPS] = sched_lcfg_tap_live;
    new_cfg[TV_LC_SEGBYTES+:TV_LOOP_SEG_BYTES_W] = new_seg_bytes;
    new_cfg[TV_LC_ROWSHIFT+:TV_LOOP_ROW_SHIFT_W] = new_row_shift;
    new_cfg[TV_LC_SLOT+:TV_RING_SLOT_W] = sched_lcfg_ring_slot;
    new_cfg[TV_LC_DEPTH+:TV_RING_DEPTH_W] = sched_lcfg_ring_depth;
    new_cfg[TV_LC_SLOTWORDS+:TV_RING_WORDS_W] = sched_lcfg_ring_words;
    new_cfg[TV_LC_STEPS+:TV_RING_DEPTH_W] = sched_lcfg_ring_steps;
    new_cfg[TV_LC_TOP+:TV_ACT_ADDR_W] = sched_lcfg_ring_top;
    new_cfg[TV_LC_TPOOLN+:TV_TPOOL_N_W] = sched_lcfg_tpool_n;
    new_cfg[TV_LC_INBITMAP] = sched_lcfg_in_bitmap;
    new_cfg[TV_LC_STEPWORDS+:TV_RING_WORDS_W] = sched_lcfg_step_words;
    new_cfg[TV_LC_FIRST] = sched_lcfg_first;
    new_cfg[TV_LC_W8] = sched_lcfg_w8;
    new_cfg[TV_LC_HBASE+:TV_ACT_ADDR_W] = sched_lcfg_h_base;
    new_cfg[TV_LC_HLIVE] = sched_lcfg_h_live;
    new_cfg[TV_LC_GRUSPAN+:TV_LOOP_SPAN_W] = new_span;
    new_cfg[TV_LC_NXSPAN+:TV_LOOP_NX_SPAN_W] = new_nx_span;
  end

  // Layer queue. Slot 0 is the layer the term stream is on, and the pass
  // side may work up to two layers ahead of it.
  reg [TV_LOOP_SLOTS-1:0] slot_valid;
  reg [TV_LC_W-1:0] slot_cfg[0:TV_LOOP_SLOTS-1];
  wire head_valid = slot_valid[0];
  wire [TV_LC_W-1:0] head_cfg = slot_cfg[0];
  wire layer_done;

  // The config bus stays up until tv_post has taken it too, so we take one
  // config per valid assertion and wait for valid to drop before the next.
  reg lcfg_taken;

  assign loop_lcfg_ready = !slot_valid[TV_LOOP_SLOTS-1] && !lcfg_taken;
  wire lcfg_take = sched_lcfg_valid && loop_lcfg_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcfg_taken <= 1'b0;
    end else if (!sched_lcfg_valid) begin
      lcfg_taken <= 1'b0;
    end else if (lcfg_take) begin
      lcfg_taken <= 1'b1;
    end
  end

  // Slots fill from 0 and move down by one as the head layer finishes
  wire [TV_LOOP_SLOTS-1:0] slot_kept = layer_done ? (slot_valid >> 1) : slot_valid;
  wire [TV_LOOP_SLOTS-1:0] slot_free = ~slot_kept;
  wire [TV_LOOP_SLOTS-1:0] slot_fill = lcfg_take ? (slot_free & ~(slot_free << 1)) : {TV_LOOP_SLOTS{1'b0}};
  wire [TV_LOOP_SLOTS-1:0] slot_weights;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {TV_LOOP_SLOTS{1'b0}};
    end else begin
      slot_valid <= slot_kept | slot_fill;
    end
  end

  genvar slot_index;

  generate
    for (slot_index = 0; slot_index < TV_LOOP_SLOTS; slot_index = slot_index + 1) begin : g_slot
      wire [  TV_LC_W-1:0] below_cfg;
      wire [TV_KIND_W-1:0] kind = slot_cfg[slot_index][TV_LC_KIND+:TV_KIND_W];

      if (slot_index < TV_LOOP_SLOTS - 1) begin : g_shift
        assign below_cfg = slot_cfg[slot_index+1];
      end else begin : g_top
        assign below_cfg = new_cfg;
      end

      always @(posedge clk) begin
        if (slot_fill[slot_index]) begin
          slot_cfg[slot_index] <= new_cfg;
        end else if (layer_done) begin
          slot_cfg[slot_index] <= below_cfg;
        end
      end

      assign slot_weights[slot_index] = (kind == TV_KIND_CONV) || (kind == TV_KIND_DWCONV) ||
          (kind == TV_KIND_PWCONV);
    end
  endgenerate

  // Pass requests, up to two layers ahead of the term stream. The pass side
  // and the mask builder work on one layer. A request waits for its
  // dead-input mask.
  reg [TV_LOOP_SLOT_W-1:0] pass_slot;
  reg [TV_TILE_W-1:0] pass_count;
  wire pass_layer_valid = slot_valid[pass_slot];
  wire [TV_LC_W-1:0] pass_cfg = slot_cfg[pass_slot];
  wire [TV_KIND_W-1:0] pass_kind = pass_cfg[TV_LC_KIND+:TV_KIND_W];
  wire pass_pool = (pass_kind == TV_KIND_AVGPOOL) || (pass_kind == TV_KIND_GAPOOL) ||
      (pass_kind == TV_KIND_TPOOL);
  wire pass_gru = pass_kind == TV_KIND_GRU;
  wire [TV_TILE_W-1:0] pass_total = pass_pool ? {TV_TILE_W{1'b0}} :
      (pass_kind == TV_KIND_FC) ? {{(TV_TILE_W - 1) {1'b0}}, 1'b1} :
      pass_gru ? TV_LOOP_GRU_PASSES[TV_TILE_W-1:0] : pass_cfg[TV_LC_OUTPW+:TV_ACT_ADDR_W];
  wire pass_all_sent = pass_count == pass_total;
  wire pass_last_slot = pass_slot == TV_LOOP_SLOT_LAST[TV_LOOP_SLOT_W-1:0];
  wire mask_ready;
  wire mask_owed;
  wire pass_taken = pass_count != {TV_TILE_W{1'b0}};

  // A layer whose first request went out early is fully sent when the
  // builder begins it, but its masks are owed only from the next cycle
  wire pass_advance = pass_layer_valid && pass_all_sent && !pass_last_slot && !mask_owed &&
      !(loop_mb_layer_next && pass_taken);

  // While the builder still owes the final mask of its layer, the next
  // layer may already send its first request when that request is late
  // anyway. It then goes out with every channel in doubt, and the builder
  // takes the layer up once the mask before it has gone. That mask waits
  // while the early request is on offer, so the request stays up until
  // tv_wdec takes it.
  wire [TV_LOOP_SLOT_W-1:0] early_slot = pass_slot + 1'b1;
  wire [TV_LC_W-1:0] early_cfg = slot_cfg[early_slot];
  wire [TV_KIND_W-1:0] early_kind = early_cfg[TV_LC_KIND+:TV_KIND_W];
  wire [TV_CH_W-1:0] early_in_ch = early_cfg[TV_LC_INCH+:TV_CH_W];
  wire early_conv = (early_kind == TV_KIND_CONV) || (early_kind == TV_KIND_DWCONV) ||
      (early_kind == TV_KIND_PWCONV);
  wire early_late = sched_zero_skip && early_conv && early_cfg[TV_LC_STREAM] && early_cfg[TV_LC_INBITMAP] &&
      (early_cfg[TV_LC_OUTPW+:TV_ACT_ADDR_W] != {TV_ACT_ADDR_W{1'b0}});
  reg early_taken;
  wire early_offer = pass_layer_valid && pass_all_sent && !pass_last_slot && mask_owed &&
      slot_valid[early_slot] && early_late && !early_taken;
  wire [TV_LOOP_DEAD_W-1:0] early_dead = ~({TV_LOOP_DEAD_W{1'b1}} << early_in_ch);

  wire own_valid = pass_layer_valid && !pass_all_sent && mask_ready;
  wire own_take = own_valid && wdec_pass_ready;
  wire early_take = early_offer && wdec_pass_ready;

  wire gru_pass_w8;
  wire [TV_CH_W-1:0] gru_pass_in_ch;
  wire [TV_GRU_H_W-1:0] gru_pass_h_ch;
  wire [TV_BYTES_W-1:0] gru_pass_w_offset;
  wire [TV_LOOP_DEAD_W-1:0] gru_pass_dead;
  wire [TV_GRU_H_MAX-1:0] gru_pass_dead_h;
  wire mask_late;

  assign loop_pass_valid = own_valid || early_offer;
  assign loop_pass_kind = early_offer ? early_kind : pass_kind;
  assign loop_pass_w_offset = early_offer ? early_cfg[TV_LC_WOFF+:TV_BYTES_W] : gru_pass_w_offset;
  assign loop_pass_w_bytes = early_offer ? early_cfg[TV_LC_WBYTES+:TV_BYTES_W] : pass_cfg[TV_LC_WBYTES+:TV_BYTES_W];
  assign loop_pass_taps = early_offer ? early_cfg[TV_LC_TAPS+:TV_TAPS_W] : pass_cfg[TV_LC_TAPS+:TV_TAPS_W];
  assign loop_pass_in_ch = early_offer ? early_in_ch : gru_pass_in_ch;
  assign loop_pass_out_ch = early_offer ? early_cfg[TV_LC_OUTCH+:TV_CH_W] : pass_cfg[TV_LC_OUTCH+:TV_CH_W];
  assign loop_pass_dead = early_offer ? early_dead : gru_pass_dead;
  assign loop_pass_first = early_offer || !pass_taken;
  assign loop_pass_w8 = !early_offer && gru_pass_w8;
  assign loop_pass_h_ch = early_offer ? {TV_GRU_H_W{1'b0}} : gru_pass_h_ch;
  assign loop_pass_dead_h = early_offer ? {TV_GRU_H_MAX{1'b0}} : gru_pass_dead_h;
  assign loop_pass_late = early_offer || mask_late;

  // The pass side leaves a layer only after its last request was taken and
  // its final mask has gone, so it never sits on a layer the term stream
  // has finished.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_slot   <= {TV_LOOP_SLOT_W{1'b0}};
      pass_count  <= {TV_TILE_W{1'b0}};
      early_taken <= 1'b0;
    end else begin
      pass_slot <= pass_slot + {{(TV_LOOP_SLOT_W - 1) {1'b0}}, pass_advance} - {
        {(TV_LOOP_SLOT_W - 1) {1'b0}}, layer_done && (pass_advance || (pass_slot != {TV_LOOP_SLOT_W{1'b0}}))
      };
      if (pass_advance) begin
        pass_count  <= {{(TV_TILE_W - 1) {1'b0}}, early_taken};
        early_taken <= 1'b0;
      end else begin
        if (own_take) begin
          pass_count <= pass_count + 1'b1;
        end
        if (early_take) begin
          early_taken <= 1'b1;
        end
      end
    end
  end

  // Dead-input masks of the pass requests
  wire [TV_LOOP_DEAD_W-1:0] mask_dead;
  wire [  TV_GRU_H_MAX-1:0] mask_dead_h;

  tv_loop_mask u_mask (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_zero_skip  (sched_zero_skip),
      .layer_valid      (pass_layer_valid),
      .layer_cfg        (pass_cfg),
      .layer_passes     (pass_total),
      .layer_taken      (pass_taken),
      .late_hold        (early_offer),
      .layer_leave      (pass_advance),
      .layer_begin      (loop_mb_layer_next),
      .pass_take        (own_take),
      .mask_ready       (mask_ready),
      .mask_dead        (mask_dead),
      .mask_dead_h      (mask_dead_h),
      .mask_late        (mask_late),
      .mask_owed        (mask_owed),
      .late_valid       (loop_mask_valid),
      .late_final       (loop_mask_final),
      .late_dead        (loop_mask_dead),
      .sched_mb_wm_tiles(sched_mb_wm_tiles),
      .sched_mb_wm_all  (sched_mb_wm_all),
      .loop_zf_buf      (loop_zf_buf),
      .loop_zf_word     (loop_zf_word),
      .act_zf_flags     (act_zf_flags),
      .loop_zb_valid    (loop_zb_valid),
      .act_zb_ready     (act_zb_ready),
      .loop_zb_buf      (loop_zb_buf),
      .loop_zb_word     (loop_zb_word),
      .act_zb_valid     (act_zb_valid),
      .act_zb_zero      (act_zb_zero),
      .act_zb_bits      (act_zb_bits),
      .post_step_zero   (post_step_zero),
      .sched_copy_zero  (sched_copy_zero)
  );

  // Term source of the head layer
  wire [TV_KIND_W-1:0] head_kind = head_cfg[TV_LC_KIND+:TV_KIND_W];
  wire head_avgpool = head_kind == TV_KIND_AVGPOOL;
  wire head_gapool = head_kind == TV_KIND_GAPOOL;
  wire head_tpool = head_kind == TV_KIND_TPOOL;
  wire head_fc = head_kind == TV_KIND_FC;
  wire head_pool = head_avgpool || head_gapool || head_tpool;
  wire head_streaming = head_cfg[TV_LC_STREAM];
  wire [TV_TAPS_W-1:0] head_taps = head_cfg[TV_LC_TAPS+:TV_TAPS_W];
  wire [TV_CH_W-1:0] head_out_ch = head_cfg[TV_LC_OUTCH+:TV_CH_W];
  wire [TV_ACT_ADDR_W-1:0] head_in_pw = head_cfg[TV_LC_INPW+:TV_ACT_ADDR_W];
  wire [TV_ACT_ADDR_W-1:0] head_out_pw = head_cfg[TV_LC_OUTPW+:TV_ACT_ADDR_W];
  wire [TV_SUBWORDS_W-1:0] head_sub_words = head_cfg[TV_LC_SUBWORDS+:TV_SUBWORDS_W];
  wire [TV_LEVEL_W-1:0] head_out_lx = head_cfg[TV_LC_OUTLX+:TV_LEVEL_W];
  wire [TV_ACT_ADDR_W-1:0] head_in_base = head_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W];
  wire [TV_RING_SLOT_W-1:0] head_ring_slot = head_cfg[TV_LC_SLOT+:TV_RING_SLOT_W];
  wire [TV_RING_DEPTH_W-1:0] head_ring_depth = head_cfg[TV_LC_DEPTH+:TV_RING_DEPTH_W];
  wire [TV_RING_WORDS_W-1:0] head_ring_words = head_cfg[TV_LC_SLOTWORDS+:TV_RING_WORDS_W];
  wire [TV_RING_DEPTH_W-1:0] head_ring_steps = head_cfg[TV_LC_STEPS+:TV_RING_DEPTH_W];
  wire [TV_ACT_ADDR_W-1:0] head_ring_top = head_cfg[TV_LC_TOP+:TV_ACT_ADDR_W];
  wire [TV_TPOOL_N_W-1:0] head_tpool_n = head_cfg[TV_LC_TPOOLN+:TV_TPOOL_N_W];

  wire head_gru;
  wire unused_pass_gru;
  wire gru_state;
  wire gru_last;
  wire [TV_LOOP_MODE_W-1:0] gru_mode;
  wire [TV_ACT_ADDR_W-1:0] gru_word;
  wire gru_dead;

  wire item_ready;
  wire take = item_ready && head_valid;

  // Output tile of the term stream. A streaming tile is one segment line, so
  // the y phase then steps with every tile.
  reg [TV_TILE_W-1:0] tile;
  reg [TV_SUBWORDS_W-1:0] tile_j;
  reg [2:0] tile_py;
  reg [2:0] tile_px;
  wire tile_j_end = head_streaming || (tile_j == head_sub_words - 1'b1);
  wire tile_px_end = {1'b0, tile_px} == ((4'd1 << head_out_lx) - 1'b1);
  wire tile_last = tile == head_out_pw - 1'b1;

  // Synthetic pooling terms
  reg [TV_CH_IDX_W-1:0] gen_ch;
  reg [TV_TAPS_W-1:0] gen_tap;
  reg [TV_ACT_ADDR_W-1:0] gen_word;
  reg [TV_SUBWORDS_W-1:0] gen_j;
  reg gen_eop;
  wire gen_tap_end = gen_tap == head_taps - 1'b1;
  wire gen_word_end = gen_word == head_in_pw - 1'b1;

  // TPOOL slot walk, from the newest slot back by one slot per term
  reg [TV_TPOOL_N_W-1:0] gen_step;
  reg [TV_RING_SLOT_W-1:0] gen_slot;
  reg [TV_ACT_ADDR_W-1:0] gen_slot_word;
  wire gen_step_start = gen_step == {TV_TPOOL_N_W{1'b0}};
  wire gen_step_end = gen_step == head_tpool_n - 1'b1;
  wire [TV_RING_SLOT_W-1:0] walk_slot = gen_step_start ? head_ring_slot : gen_slot;
  wire [TV_ACT_ADDR_W-1:0] walk_word = gen_step_start ? head_in_base : gen_slot_word;
  wire walk_wrap = walk_slot == {TV_RING_SLOT_W{1'b0}};
  wire [TV_RING_DEPTH_W-1:0] walk_depth_last = head_ring_depth - 1'b1;
  wire [TV_RING_SLOT_W-1:0] walk_slot_next = walk_wrap ? walk_depth_last[TV_RING_SLOT_W-1:0] :
      walk_slot - 1'b1;
  wire [TV_ACT_ADDR_W-1:0] walk_word_next = walk_wrap ? head_ring_top :
      walk_word - {{(TV_ACT_ADDR_W - TV_RING_WORDS_W) {1'b0}}, head_ring_words};
  wire walk_dead = gen_step >= head_ring_steps;
  wire [TV_ACT_ADDR_W-1:0] walk_read = walk_word + {{(TV_ACT_ADDR_W - TV_CH_IDX_W) {1'b0}}, gen_ch};
  wire unused_walk = ^walk_depth_last[TV_RING_DEPTH_W-1:TV_RING_SLOT_W];

  // A TPOOL channel loop runs over the 64-channel words of the vector
  wire [TV_CH_W-1:0] gen_ch_count = head_tpool ? head_in_pw[TV_CH_W-1:0] : head_out_ch;
  wire unused_head_in_pw = ^head_in_pw[TV_ACT_ADDR_W-1:TV_CH_W];
  wire gen_inner_end = head_gru || (head_gapool ? gen_word_end : head_tpool ? gen_step_end : gen_tap_end);
  wire gen_ch_end = head_gru || ({{(TV_CH_W - TV_CH_IDX_W) {1'b0}}, gen_ch} == gen_ch_count - 1'b1);

  // GRU pass sequencing
  tv_loop_gru u_gru (
      .sched_lcfg_in_ch  (sched_lcfg_in_ch),
      .sched_lcfg_out_ch (sched_lcfg_out_ch),
      .new_span          (new_span),
      .new_nx_span       (new_nx_span),
      .pass_cfg          (pass_cfg),
      .pass_count        (pass_count),
      .mask_dead         (mask_dead),
      .mask_dead_h       (mask_dead_h),
      .pass_gru          (unused_pass_gru),
      .loop_pass_w8      (gru_pass_w8),
      .loop_pass_in_ch   (gru_pass_in_ch),
      .loop_pass_h_ch    (gru_pass_h_ch),
      .loop_pass_w_offset(gru_pass_w_offset),
      .loop_pass_dead    (gru_pass_dead),
      .loop_pass_dead_h  (gru_pass_dead_h),
      .head_cfg          (head_cfg),
      .tile              (tile),
      .wdec_term_h       (wdec_term_h),
      .wdec_term_ic      (wdec_term_ic),
      .head_gru          (head_gru),
      .gru_state         (gru_state),
      .gru_last          (gru_last),
      .gru_mode          (gru_mode),
      .gru_word          (gru_word),
      .gru_dead          (gru_dead)
  );

  // Source select. Pooling terms and the GRU state term are made here.
  wire head_gen = head_pool || gru_state;
  wire src_valid = head_valid && (head_gen || wdec_term_valid);
  wire src_eop = head_gen ? gen_eop : wdec_term_eop;
  wire src_fire = take && src_valid;
  wire eop_fire = src_fire && src_eop;

  assign loop_term_ready = take && !head_gen;
  assign layer_done = eop_fire && (head_gru ? gru_last : (head_fc || head_gapool || head_tpool || tile_last));

  // First item of the head layer
  reg head_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_started <= 1'b0;
    end else if (layer_done) begin
      head_started <= 1'b0;
    end else if (src_fire) begin
      head_started <= 1'b1;
    end
  end

  // Stream reports
  tv_loop_report u_report (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_valid      (slot_valid),
      .slot_weights    (slot_weights),
      .head_first_item (src_fire && !head_started),
      .layer_done      (layer_done),
      .check_valid     (wdec_check_valid),
      .check_err       (wdec_check_err),
      .loop_stream_done(loop_stream_done),
      .loop_stream_err (loop_stream_err)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile    <= {TV_TILE_W{1'b0}};
      tile_j  <= {TV_SUBWORDS_W{1'b0}};
      tile_py <= 3'd0;
      tile_px <= 3'd0;
    end else if (layer_done) begin
      tile    <= {TV_TILE_W{1'b0}};
      tile_j  <= {TV_SUBWORDS_W{1'b0}};
      tile_py <= 3'd0;
      tile_px <= 3'd0;
    end else if (eop_fire) begin
      tile <= tile + 1'b1;
      if (!tile_j_end) begin
        tile_j <= tile_j + 1'b1;
      end else begin
        tile_j <= {TV_SUBWORDS_W{1'b0}};
        if (!tile_px_end) begin
          tile_px <= tile_px + 1'b1;
        end else begin
          tile_px <= 3'd0;
          tile_py <= tile_py + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ch   <= {TV_CH_IDX_W{1'b0}};
      gen_tap  <= {TV_TAPS_W{1'b0}};
      gen_word <= {TV_ACT_ADDR_W{1'b0}};
      gen_j    <= {TV_SUBWORDS_W{1'b0}};
      gen_eop  <= 1'b0;
    end else if (layer_done) begin
      gen_ch   <= {TV_CH_IDX_W{1'b0}};
      gen_tap  <= {TV_TAPS_W{1'b0}};
      gen_word <= {TV_ACT_ADDR_W{1'b0}};
      gen_j    <= {TV_SUBWORDS_W{1'b0}};
      gen_eop  <= 1'b0;
    end else if (src_fire && head_gen) begin
      if (gen_eop) begin
        gen_eop <= 1'b0;
      end else begin
        gen_tap <= gen_tap_end ? {TV_TAPS_W{1'b0}} : gen_tap + 1'b1;
        gen_word <= gen_word_end ? {TV_ACT_ADDR_W{1'b0}} : gen_word + 1'b1;
        gen_j    <= (gen_word_end || gen_j == head_sub_words - 1'b1) ? {TV_SUBWORDS_W{1'b0}} : gen_j + 1'b1;
        if (gen_inner_end) begin
          gen_ch  <= gen_ch_end ? {TV_CH_IDX_W{1'b0}} : gen_ch + 1'b1;
          gen_eop <= gen_ch_end;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_step      <= {TV_TPOOL_N_W{1'b0}};
      gen_slot      <= {TV_RING_SLOT_W{1'b0}};
      gen_slot_word <= {TV_ACT_ADDR_W{1'b0}};
    end else if (layer_done) begin
      gen_step <= {TV_TPOOL_N_W{1'b0}};
    end else if (src_fire && head_tpool && !gen_eop) begin
      gen_step      <= gen_step_end ? {TV_TPOOL_N_W{1'b0}} : gen_step + 1'b1;
      gen_slot      <= walk_slot_next;
      gen_slot_word <= walk_word_next;
    end
  end

  // Item for the address pipeline
  reg [TV_TAG_W-1:0] item_tag;
  reg [TV_LOOP_MODE_W-1:0] item_mode;
  wire gen_first = head_gru || (head_gapool ? (gen_word == {TV_ACT_ADDR_W{1'b0}}) :
      head_tpool ? gen_step_start : (gen_tap == {TV_TAPS_W{1'b0}}));
  wire tile_zero = head_fc || head_gapool || head_tpool;

  always @(*) begin
    item_tag = {TV_TAG_W{1'b0}};
    item_tag[TV_TAG_EOP] = src_eop;
    item_tag[TV_TAG_TILE_LSB+:TV_TILE_W] = tile_zero ? {TV_TILE_W{1'b0}} : tile;
    if (head_gen) begin
      item_tag[TV_TAG_FIRST] = !gen_eop && gen_first;
      item_tag[TV_TAG_LAST] = !gen_eop && gen_inner_end;
      item_tag[TV_TAG_OC_LSB+:TV_CH_IDX_W] = gen_eop ? {TV_CH_IDX_W{1'b0}} : gen_ch;
    end else begin
      item_tag[TV_TAG_NEG] = wdec_term_neg;
      item_tag[TV_TAG_SHIFT_LSB+:TV_DIGIT_SHIFT_W] = wdec_term_shift;
      item_tag[TV_TAG_FIRST] = wdec_term_first;
      item_tag[TV_TAG_LAST] = wdec_term_last;
      item_tag[TV_TAG_OC_LSB+:TV_CH_IDX_W] = wdec_term_oc;
      item_tag[TV_TAG_EMPTY_LSB+:TV_EMPTY_W] = wdec_term_empty;
      item_tag[TV_TAG_DENSE] = wdec_term_dense;
      item_tag[TV_TAG_LANE_NZ_LSB+:TV_LANES] = wdec_term_lane_nz;
      item_tag[TV_TAG_LANE_NEG_LSB+:TV_LANES] = wdec_term_lane_neg;
      item_tag[TV_TAG_LANE_SHIFT_LSB+:TV_LANES*TV_LANE_SHIFT_W] = wdec_term_lane_shift;
    end
    if (src_eop) begin
      item_mode = TV_LOOP_MODE_EOP;
    end else if (head_fc) begin
      item_mode = TV_LOOP_MODE_VECTOR;
    end else if (head_tpool) begin
      item_mode = TV_LOOP_MODE_SLOT;
    end else if (head_gru) begin
      item_mode = gru_mode;
    end else if (head_streaming) begin
      item_mode = TV_LOOP_MODE_LINE;
    end else if (head_gapool) begin
      item_mode = TV_LOOP_MODE_WORD;
    end else begin
      item_mode = TV_LOOP_MODE_TAP;
    end
  end

  // A streaming GAPOOL term reads segment gen_word, which the pipeline takes
  // as the output segment of a 1x1 tap
  wire [TV_LOOP_PHASE_W-1:0] item_py = (head_streaming && head_gapool) ?
      gen_word[TV_LOOP_PHASE_W-1:0] : tile_py;

  tv_loop_addr u_addr (
      .clk              (clk),
      .rst_n            (rst_n),
      .item_valid       (src_valid),
      .item_ready       (item_ready),
      .item_first       (!head_started),
      .item_mode        (item_mode),
      .item_cfg         (head_cfg),
      .item_tag         (item_tag),
      .item_chan        (head_gen ? gen_ch : wdec_term_ic),
      .item_tap         (head_gen ? gen_tap : wdec_term_tap),
      .item_word        (head_tpool ? walk_read : head_gru ? gru_word : gen_word),
      .item_j           (head_gapool ? gen_j : tile_j),
      .item_py          (item_py),
      .item_px          (tile_px),
      .item_dead        ((head_tpool && walk_dead) || (head_gru && gru_dead)),
      .item_edge        ((head_tpool && gen_ch_end) || head_gru),
      .sched_rd_wm_tiles(sched_rd_wm_tiles),
      .sched_rd_wm_all  (sched_rd_wm_all),
      .col_stall        (col_stall),
      .layer_next       (loop_layer_next),
      .loop_rd_valid    (loop_rd_valid),
      .act_rd_ready     (act_rd_ready),
      .loop_rd_buf      (loop_rd_buf),
      .loop_rd_word     (loop_rd_word),
      .loop_rd_offset   (loop_rd_offset),
      .loop_rd_mask     (loop_rd_mask),
      .loop_rd_bcast    (loop_rd_bcast),
      .loop_rd_tag      (loop_rd_tag)
  );

endmodule
