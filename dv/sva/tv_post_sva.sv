// Bound checker for tv_post
module tv_post_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          sched_lcfg_valid,
    input logic          post_lcfg_ready,
    input logic [   3:0] sched_lcfg_kind,
    input logic [   8:0] sched_lcfg_out_ch,
    input logic [   9:0] sched_lcfg_out_plane_words,
    input logic          sched_lcfg_in_buf,
    input logic [  15:0] sched_lcfg_p_offset,
    input logic [   5:0] sched_lcfg_sub_rows,
    input logic          sched_lcfg_stream,
    input logic [   9:0] sched_lcfg_out_base,
    input logic          sched_lcfg_out_bitmap,
    input logic          col_out_valid,
    input logic          post_in_ready,
    input logic [   7:0] col_out_oc,
    input logic [   9:0] col_out_tile,
    input logic          post_slot_req,
    input logic [   9:0] post_slot_addr,
    input logic          dma_slot_gnt,
    input logic          dma_slot_rvalid,
    input logic          fifo_push_ready,
    input logic          post_wr_valid,
    input logic          post_wr_buf,
    input logic [   9:0] post_wr_word,
    input logic [ 511:0] post_wr_data,
    input logic          post_layer_done,
    input logic [ 255:0] post_step_zero,
    input logic [   1:0] stage_valid,
    input logic          stage_head,
    input logic          stage_tail,
    input logic [1535:0] head_acc,
    input logic          issue,
    input logic          is_real,
    input logic          is_mark,
    input logic          item_done,
    input logic [   5:0] sub,
    input logic [   8:0] chan,
    input logic [   9:0] tile,
    input logic [   8:0] cur_out_ch,
    input logic          cur_gap,
    input logic          cur_group,
    input logic          cur_gru,
    input logic          pool_enter,
    input logic [  23:0] pool_sum,
    input logic          pool_push,
    input logic          pool_push_ready,
    input logic          use_hold,
    input logic [  23:0] hold_bias,
    input logic [  23:0] rec_bias,
    input logic [ 191:0] bias_copies,
    input logic          cur_last,
    input logic          quad_real,
    input logic [   2:0] quad_count,
    input logic          gate_job_s0
);

  default clocking cb @(posedge clk);
  endclocking

  // The clock is gated, so a reset can come and go between two edges. We
  // hold the checks off for a few edges after any reset to drop attempts
  // that started before it.
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  wire copy = col_out_valid && post_in_ready;

  // Staging entries
  a_staging_not_overrun :
  assert property (copy |-> !stage_valid[stage_tail]);
  a_retire_valid_entry :
  assert property (item_done |-> stage_valid[stage_head]);

  // Channel order within a pass
  logic [7:0] entry_oc  [2];
  logic [9:0] entry_tile[2];
  always_ff @(posedge clk) begin
    if (copy) begin
      entry_oc[stage_tail]   <= col_out_oc;
      entry_tile[stage_tail] <= col_out_tile;
    end
  end

  wire [8:0] groups = (cur_out_ch + 9'd63) >> 6;
  a_bank_channel :
  assert property (issue && is_real && !cur_gap && (sub == 6'd0) |->
      chan == {1'b0, entry_oc[stage_head]});
  a_bank_tile :
  assert property (issue && is_real && !cur_gap && !cur_group && !cur_gru |->
      tile == entry_tile[stage_head]);
  a_pass_complete :
  assert property (issue && is_mark |-> chan == (cur_gru ? 9'd1 : (cur_group ? groups : cur_out_ch)));

  // Pooled channels: each bank leaves the head for the adder tree, and its
  // job issues later with the lane sum of that bank and the bank's channel.
  // Nothing else of the layer issues while a sum is pending, and the sum
  // queue is never full when a sum arrives.
  logic signed [31:0] lane_sum;
  always_comb begin
    lane_sum = 0;
    for (int lane = 0; lane < 64; lane++) lane_sum += 32'(signed'(head_acc[lane*24+:24]));
  end

  typedef struct {
    logic [7:0] oc;
    logic signed [31:0] sum;
  } pooled_t;
  pooled_t pooled[$];
  pooled_t pooled_head;
  wire pooled_issue = issue && is_real && cur_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pooled.delete();
    end else begin
      if (pooled_issue && pooled.size() != 0) void'(pooled.pop_front());
      if (pool_enter) pooled.push_back('{entry_oc[stage_head], lane_sum});
    end
  end

  always_comb pooled_head = (pooled.size() != 0) ? pooled[0] : '{8'd0, 32'sd0};

  a_pool_pending :
  assert property (pooled_issue |-> pooled.size() != 0);
  a_pool_sum :
  assert property (pooled_issue |-> pooled_head.sum == 32'(signed'(pool_sum)));
  a_pool_channel :
  assert property (pooled_issue |-> chan == {1'b0, pooled_head.oc});
  a_pool_in_order :
  assert property (issue && cur_gap && !is_real |-> pooled.size() == 0);
  a_pool_entry_real :
  assert property (pool_enter |-> stage_valid[stage_head] && is_real && cur_gap);
  a_pool_queue_room :
  assert property (pool_push |-> pool_push_ready);

  c_pool_back_to_back :
  cover property (pooled_issue ##1 pooled_issue ##1 pooled_issue ##1 pooled_issue);

  // Every bias copy of the requantizer holds the bias of the job it takes
  wire [23:0] job_bias = use_hold ? hold_bias : rec_bias;
  a_bias_copies :
  assert property (issue && !cur_gru && !quad_real |-> bias_copies == {8{job_bias}});

  // Four-lane group jobs: only in a group layer that sends no logits, four
  // lanes apart from lane 0, and each group whole before the next. A unit
  // job waits a cycle, so every other job of the layer waits behind it.
  a_quad_layer :
  assert property (quad_real |-> cur_group && !cur_last);
  a_quad_lanes :
  assert property (issue && quad_real |-> sub[1:0] == 2'b00 && quad_count <= 3'd4);
  a_quad_alone :
  assert property (gate_job_s0 && !cur_gru |-> !(issue && !quad_real));
  c_quad_back_to_back :
  cover property (issue && quad_real ##1 issue && quad_real);

  // A config is taken once. tv_sched drives one valid for tv_loop and tv_post,
  // so a config still on the bus in the cycle after tv_post took it would be
  // taken again. Consecutive layers differ at least in their input buffer.
  wire config_take = sched_lcfg_valid && post_lcfg_ready;
  a_config_taken_once :
  assert property (config_take |=> !(config_take && $stable(
      sched_lcfg_in_buf
  ) && $stable(
      sched_lcfg_p_offset
  )));

  // Parameter prefetch
  a_fifo_room :
  assert property (dma_slot_rvalid |-> fifo_push_ready);
  a_slot_addr_held :
  assert property (post_slot_req && !dma_slot_gnt |=> !post_slot_req || $stable(post_slot_addr));

  // Every output word of a layer written exactly once, inside the layer's
  // area from its output base. A streaming plane layer fills
  // ceil(lines x R0 / 64) words and its last word ends in zero bytes. With a
  // bitmap the area has one more word, which must come after every step word
  // and hold the zero bits of the step's channels as written.
  typedef struct {
    int unsigned base;
    int unsigned words;
    int unsigned step_words;
    int unsigned tail;
    int unsigned line_bytes;
    int unsigned channels;
    bit packed_lines;
    bit bitmap;
  } area_t;
  area_t areas[$];
  area_t area;
  logic [767:0] written;
  int unsigned written_count;
  logic duplicate;
  logic outside;
  logic tail_dirty;
  logic [255:0] line_nonzero;
  logic [255:0] word_nonzero;
  logic [255:0] channel_mask;
  logic [255:0] step_zero_expected;
  logic bitmap_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      areas.delete();
      written <= '0;
      written_count <= 0;
      line_nonzero <= '0;
    end else begin
      if (sched_lcfg_valid && post_lcfg_ready) begin
        area_t next;
        int unsigned bytes;
        next.base = int'(sched_lcfg_out_base);
        next.packed_lines = 1'b0;
        next.bitmap = 1'b0;
        next.tail = 0;
        next.line_bytes = int'(sched_lcfg_sub_rows);
        next.channels = int'(sched_lcfg_out_ch);
        if (sched_lcfg_kind inside {4'd4, 4'd5, 4'd6, 4'd7}) begin
          next.words = (int'(sched_lcfg_out_ch) + 63) / 64;
        end else if (sched_lcfg_stream) begin
          bytes = int'(sched_lcfg_out_ch) * int'(sched_lcfg_out_plane_words) *
              int'(sched_lcfg_sub_rows);
          next.words = (bytes + 63) / 64;
          next.tail = bytes % 64;
          next.packed_lines = 1'b1;
          next.bitmap = sched_lcfg_out_bitmap;
        end else begin
          next.words = int'(sched_lcfg_out_ch) * int'(sched_lcfg_out_plane_words);
        end
        next.step_words = next.words;
        if (next.bitmap) next.words = next.words + 1;
        areas.push_back(next);
      end
      if (post_layer_done) begin
        written <= '0;
        written_count <= 0;
        line_nonzero <= '0;
        if (areas.size() != 0) void'(areas.pop_front());
      end else if (post_wr_valid) begin
        written[post_wr_word] <= 1'b1;
        written_count <= written_count + 1;
        line_nonzero <= line_nonzero | word_nonzero;
      end
    end
  end

  // Channels with a nonzero byte in a step word, from the slot layout
  always_comb begin
    word_nonzero = '0;
    if (post_wr_valid && area.packed_lines && area.line_bytes != 0 &&
        int'(post_wr_word) >= area.base && int'(post_wr_word) < area.base + area.step_words) begin
      for (int b = 0; b < 64; b++) begin
        int unsigned at;
        at = (int'(post_wr_word) - area.base) * 64 + b;
        if (post_wr_data[8*b+:8] != 8'd0)
          word_nonzero[(at/area.line_bytes)%area.channels] = 1'b1;
      end
    end
  end

  always_comb begin
    area = (areas.size() != 0) ? areas[0] : '{0, 0, 0, 0, 0, 0, 1'b0, 1'b0};
    duplicate = post_wr_valid && (post_wr_word > 10'd767 || written[post_wr_word]);
    outside = post_wr_valid && (int'(post_wr_word) < area.base ||
        int'(post_wr_word) >= area.base + area.words);
    tail_dirty = post_wr_valid && area.packed_lines && area.tail != 0 &&
        int'(post_wr_word) == area.base + area.step_words - 1 &&
        (post_wr_data >> (8 * area.tail)) != '0;
    channel_mask = '0;
    for (int c = 0; c < 256; c++) channel_mask[c] = c < area.channels;
    step_zero_expected = ~line_nonzero & channel_mask;
    bitmap_write = post_wr_valid && area.bitmap &&
        int'(post_wr_word) == area.base + area.step_words;
  end

  a_write_once :
  assert property (!duplicate);
  a_write_inside :
  assert property (!outside);
  a_slot_tail_zero :
  assert property (!tail_dirty);
  a_layer_complete :
  assert property (post_layer_done |-> areas.size() != 0 && written_count == areas[0].words);

  // Bitmap word and zero bits of a streaming step
  a_bitmap_after_step :
  assert property (bitmap_write |-> written_count == area.step_words);
  a_bitmap_bits :
  assert property (bitmap_write |-> post_wr_data == {256'd0, step_zero_expected});
  a_step_zero_bits :
  assert property (post_layer_done && area.packed_lines |-> post_step_zero == step_zero_expected);

  c_post_bitmap_write :
  cover property (bitmap_write && post_wr_data[255:0] != '0);

  c_both_entries_full :
  cover property (stage_valid == 2'b11);

endmodule

bind tv_post tv_post_sva u_tv_post_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_lcfg_valid          (sched_lcfg_valid),
    .post_lcfg_ready           (post_lcfg_ready),
    .sched_lcfg_kind           (sched_lcfg_kind),
    .sched_lcfg_out_ch         (sched_lcfg_out_ch),
    .sched_lcfg_out_plane_words(sched_lcfg_out_plane_words),
    .sched_lcfg_in_buf         (sched_lcfg_in_buf),
    .sched_lcfg_p_offset       (sched_lcfg_p_offset),
    .sched_lcfg_sub_rows       (sched_lcfg_sub_rows),
    .sched_lcfg_stream         (sched_lcfg_stream),
    .sched_lcfg_out_base       (sched_lcfg_out_base),
    .sched_lcfg_out_bitmap     (sched_lcfg_out_bitmap),
    .col_out_valid             (col_out_valid),
    .post_in_ready             (post_in_ready),
    .col_out_oc                (col_out_oc),
    .col_out_tile              (col_out_tile),
    .post_slot_req             (post_slot_req),
    .post_slot_addr            (post_slot_addr),
    .dma_slot_gnt              (dma_slot_gnt),
    .dma_slot_rvalid           (dma_slot_rvalid),
    .fifo_push_ready           (u_param.fifo_push_ready),
    .post_wr_valid             (post_wr_valid),
    .post_wr_buf               (post_wr_buf),
    .post_wr_word              (post_wr_word),
    .post_wr_data              (post_wr_data),
    .post_layer_done           (post_layer_done),
    .post_step_zero            (post_step_zero),
    .stage_valid               (stage_valid),
    .stage_head                (stage_head),
    .stage_tail                (stage_tail),
    .head_acc                  (head_acc),
    .issue                     (issue),
    .is_real                   (is_real),
    .is_mark                   (is_mark),
    .item_done                 (item_done),
    .sub                       (sub),
    .chan                      (chan),
    .tile                      (tile),
    .cur_out_ch                (cur_out_ch),
    .cur_gap                   (cur_gap),
    .cur_group                 (cur_group),
    .cur_gru                   (cur_gru),
    .pool_enter                (pool_enter),
    .pool_sum                  (pool_sum),
    .pool_push                 (u_pool.part_valid),
    .pool_push_ready           (u_pool.queue_push_ready),
    .use_hold                  (use_hold),
    .hold_bias                 (hold_bias),
    .rec_bias                  (rec_bias),
    .bias_copies               (u_requant.group_bias_s0),
    .cur_last                  (cur_last),
    .quad_real                 (quad_real),
    .quad_count                (quad_count),
    .gate_job_s0               (gate_job_s0)
);

// Write combiner: lines arrive in slot order, and a combined write never
// meets a direct one
module tv_post_combine_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       line_valid,
    input logic [6:0] line_bytes,
    input logic       a_line,
    input logic [5:0] a_start,
    input logic [6:0] a_bytes,
    input logic [9:0] a_word,
    input logic [5:0] open_fill,
    input logic [9:0] open_word,
    input logic       a_flush,
    input logic       a_line_flush,
    input logic       a_bitmap,
    input logic       a_tile_done,
    input logic       mark_write,
    input logic       tile_done_late,
    input logic       comb_wr_valid,
    input logic       direct_write,
    input logic [255:0] step_zero
);

  default clocking cb @(posedge clk);
  endclocking

  // A reset between two edges of the gated clock clears the zero bits, so
  // the checks wait a few edges after any reset, as in tv_post_sva
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  a_line_length :
  assert property (line_valid |-> line_bytes inside {7'd5, 7'd10, 7'd20, 7'd40});
  a_line_follows :
  assert property (a_line |-> a_start == open_fill);
  a_line_same_word :
  assert property (a_line && (a_start != 6'd0) |-> a_word == open_word);
  a_no_write_collision :
  assert property (!(comb_wr_valid && direct_write));
  a_step_zero_held :
  assert property (!a_line |=> $stable(step_zero));

  // The step's last line leaves the open word empty unless it crossed into
  // a new one, and a marker's late pulse never meets the next marker's own
  a_last_line_written :
  assert property (a_line && a_line_flush |-> comb_wr_valid);
  a_last_line_empty :
  assert property (a_line && a_line_flush && (7'(a_start) + a_bytes <= 7'd64) |=> open_fill == 6'd0);
  a_flush_or_bitmap :
  assert property (!(a_flush && open_fill != 6'd0 && a_bitmap));
  a_pulses_apart :
  assert property (!(tile_done_late && a_tile_done && !mark_write));

  c_straddle :
  cover property (a_line && (7'(a_start) + a_bytes > 7'd64));
  c_word_exact :
  cover property (a_line && (7'(a_start) + a_bytes == 7'd64));
  c_flush :
  cover property (a_flush && (open_fill != 6'd0));

endmodule

bind tv_post_pack tv_post_combine_sva u_tv_post_combine_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .line_valid   (u_combine.line_valid),
    .line_bytes   (u_combine.line_bytes),
    .a_line       (u_combine.a_line),
    .a_start      (u_combine.a_start),
    .a_bytes      (u_combine.a_bytes),
    .a_word       (u_combine.a_word),
    .open_fill    (u_combine.open_fill),
    .open_word    (u_combine.open_word),
    .a_flush      (u_combine.a_flush),
    .a_line_flush (u_combine.a_line_flush),
    .a_bitmap     (u_combine.a_bitmap),
    .a_tile_done  (u_combine.a_tile_done),
    .mark_write   (u_combine.mark_write),
    .tile_done_late(u_combine.tile_done_late),
    .comb_wr_valid(comb_wr_valid),
    .direct_write (direct_write),
    .step_zero    (u_combine.step_zero)
);

// Bias byte store: every lane of a requantized bias-only result holds one
// byte, and a drain writes that byte of the channel's first bias-only result
// in the layer, under the same keep mask as the requantizer's own words
module tv_post_drain_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         out_valid,
    input logic [ 64:0] out_ctl,
    input logic [255:0] out_bytes,
    input logic [511:0] out_kept,
    input logic         line_valid,
    input logic [319:0] line_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [7:0] chan = out_ctl[43+:8];
  wire drain = out_valid && out_ctl[51];
  wire store = out_valid && out_ctl[52];
  wire layer_done = out_valid && out_ctl[28];
  wire [6:0] keep = out_ctl[29+:7];

  logic [255:0] seen;
  logic [7:0] first_byte[256];
  logic [511:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (layer_done) begin
      seen <= '0;
    end else if (store && !seen[chan]) begin
      seen[chan] <= 1'b1;
      first_byte[chan] <= out_bytes[7:0];
    end
  end

  always_comb begin
    for (int b = 0; b < 64; b++) expected[8*b+:8] = b < int'(keep) ? first_byte[chan] : 8'd0;
  end

  a_bias_lanes_equal :
  assert property (store |-> out_bytes == {32{out_bytes[7:0]}});
  a_drain_after_store :
  assert property (drain |-> seen[chan]);
  a_drain_data :
  assert property (drain |-> out_kept == expected);
  a_drain_line :
  assert property (drain && line_valid |-> line_data == expected[319:0]);

  c_post_bias_byte_drain :
  cover property (drain);

endmodule

bind tv_post_pack tv_post_drain_sva u_tv_post_drain_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_valid (out_valid),
    .out_ctl   (out_ctl),
    .out_bytes (out_bytes),
    .out_kept  (out_kept),
    .line_valid(u_combine.line_valid),
    .line_data (u_combine.line_data)
);
