// Checkers for tv_sched and its feature copy, bound into every instance

module tv_sched_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        mel_frame_valid,
    input logic        sched_frame_ack,
    input logic        sched_copy_hold,
    input logic        sched_ring_rd_valid,
    input logic        reg_bind_valid,
    input logic        reg_bind_model,
    input logic [ 1:0] sched_bound,
    input logic [ 1:0] sched_pending,
    input logic [ 3:0] sched_model_slot,
    input logic        sched_busy,
    input logic        sched_hop_done,
    input logic        sched_err_overrun,
    input logic        sched_err_bind,
    input logic        sched_err_model,
    input logic        sched_err_stream,
    input logic [ 1:0] sched_slot_sel,
    input logic        sched_slot_req,
    input logic [ 9:0] sched_slot_addr,
    input logic        dma_slot_gnt,
    input logic        sched_copy_wr_valid,
    input logic [ 9:0] sched_copy_wr_word,
    input logic        sched_eng_clk_en,
    input logic        reg_zero_skip,
    input logic        sched_zero_skip,
    input logic        sched_lcfg_valid,
    input logic        loop_lcfg_ready,
    input logic        post_lcfg_ready,
    input logic [ 3:0] sched_lcfg_kind,
    input logic [ 8:0] sched_lcfg_in_ch,
    input logic [ 8:0] sched_lcfg_out_ch,
    input logic [15:0] sched_lcfg_w_offset,
    input logic        sched_lcfg_in_buf,
    input logic [ 9:0] sched_lcfg_in_plane_words,
    input logic [ 9:0] sched_lcfg_out_plane_words,
    input logic        sched_lcfg_last,
    input logic        sched_lcfg_stream,
    input logic        sched_lcfg_in_bitmap,
    input logic [ 7:0] sched_lcfg_step_words,
    input logic        sched_lcfg_first,
    input logic        sched_lcfg_out_bitmap,
    input logic [ 1:0] sched_lcfg_clamp,
    input logic        sched_lcfg_out_vector,
    input logic        sched_lcfg_w8,
    input logic [ 9:0] sched_lcfg_h_base,
    input logic        sched_lcfg_h_live,
    input logic        loop_layer_next,
    input logic        loop_stream_done,
    input logic        loop_stream_err,
    input logic        post_tile_done,
    input logic        post_layer_done,
    input logic [ 9:0] sched_rd_wm_tiles,
    input logic        sched_rd_wm_all,
    input logic        loop_mb_layer_next,
    input logic [ 9:0] sched_mb_wm_tiles,
    input logic        sched_mb_wm_all,
    input logic        model_select,
    input logic        sched_det_start,
    input logic [ 4:0] sched_det_nclass,
    input logic [ 1:0] sched_det_clear,
    input logic        det_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire hop_start = sched_frame_ack && !sched_err_overrun;

  // Frame handshake
  a_ack_pulse :
  assert property (sched_frame_ack |=> !sched_frame_ack);
  a_ack_answers :
  assert property (sched_frame_ack |-> $past(mel_frame_valid));
  a_ack_prompt :
  assert property (mel_frame_valid && !sched_frame_ack |=> sched_frame_ack);
  a_overrun_busy :
  assert property (sched_err_overrun |-> sched_frame_ack && $past(sched_busy));
  a_hold_rise :
  assert property ($rose(sched_copy_hold) |-> hop_start);
  a_start_hold :
  assert property (hop_start |-> sched_copy_hold && sched_busy);
  a_ring_in_hold :
  assert property (sched_ring_rd_valid |-> sched_copy_hold);

  // Binds change state only at a hop start, before the first model
  a_bind_recorded :
  assert property (reg_bind_valid |=> sched_pending[$past(reg_bind_model)]);
  a_clear_bound :
  assert property (sched_det_clear[0] |-> sched_bound[0]);

  // Hop end
  a_done_ends_hop :
  assert property (sched_hop_done |-> !sched_busy && $past(sched_busy));
  a_busy_falls :
  assert property ($fell(sched_busy) |-> sched_hop_done);
  a_model_error_in_hop :
  assert property (sched_err_model |-> sched_busy);

  // Engine clock covers every engine-side transfer
  a_clock_busy :
  assert property ($past(sched_busy) |-> sched_eng_clk_en);
  a_clock_lcfg :
  assert property (sched_lcfg_valid |-> sched_eng_clk_en);
  a_clock_copy :
  assert property (sched_copy_wr_valid |-> sched_eng_clk_en);
  a_copy_word :
  assert property (sched_copy_wr_valid |-> sched_copy_wr_word < 10'd768);
  a_copy_wm :
  assert property (sched_copy_wr_valid |-> !sched_rd_wm_all);

  // The tile watermark moves only with tile, layer or loop progress
  a_wm_tiles_quiet :
  assert property (!loop_layer_next && !post_tile_done && !post_layer_done |=> $stable(
      sched_rd_wm_tiles
  ));
  a_wm_tiles_split :
  assert property (sched_rd_wm_all |-> sched_rd_wm_tiles == 10'd0);

  // Skipping enable, taken at hop start and held for the hop
  a_skip_at_start :
  assert property (hop_start |-> sched_zero_skip == $past(reg_zero_skip));
  a_skip_held :
  assert property ($changed(sched_zero_skip) |-> hop_start);

  // Builder watermark. It never closes again and its tile count never falls
  // while the builder stays on one layer of one model.
  a_mb_split :
  assert property (sched_mb_wm_all |-> sched_mb_wm_tiles == 10'd0);
  a_mb_stream :
  assert property (sched_lcfg_stream |-> sched_mb_wm_tiles == 10'd0);
  a_mb_copy :
  assert property (sched_copy_wr_valid |-> !sched_mb_wm_all);
  a_mb_quiet :
  assert property (!loop_mb_layer_next && !post_tile_done && !post_layer_done |=> $stable(
      sched_mb_wm_tiles
  ));
  a_mb_no_close :
  assert property (!loop_mb_layer_next && !model_select && sched_mb_wm_all |=> sched_mb_wm_all);
  a_mb_grows :
  assert property (!loop_mb_layer_next && !model_select |=> sched_mb_wm_all ||
      sched_mb_wm_tiles >= $past(
      sched_mb_wm_tiles
  ));

  // With the builder and tv_loop on the same layer both watermarks agree
  logic signed [6:0] mb_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mb_lead <= '0;
    else if (model_select) mb_lead <= '0;
    else mb_lead <= mb_lead + 7'(loop_mb_layer_next) - 7'(loop_layer_next);
  end

  a_mb_same_layer :
  assert property (mb_lead == 7'sd0 |-> sched_mb_wm_all == sched_rd_wm_all &&
      sched_mb_wm_tiles == sched_rd_wm_tiles);

  c_mb_ahead :
  cover property (mb_lead > 7'sd0 && sched_mb_wm_tiles != 10'd0);
  c_mb_behind :
  cover property (mb_lead < 7'sd0);
  c_skip_off :
  cover property (hop_start && !sched_zero_skip);

  // Slot reads
  a_slot_held :
  assert property (sched_slot_req && !dma_slot_gnt |=> sched_slot_req && $stable(
      sched_slot_addr
  ) && $stable(
      sched_slot_sel
  ));
  a_slot_known :
  assert property (sched_slot_req |-> sched_slot_sel != 2'd3);

  // Layer configuration held until both units took it
  logic loop_took;
  logic post_took;
  wire  taken = (loop_took || loop_lcfg_ready) && (post_took || post_lcfg_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_took <= 1'b0;
      post_took <= 1'b0;
    end else if (!sched_lcfg_valid || taken) begin
      loop_took <= 1'b0;
      post_took <= 1'b0;
    end else begin
      loop_took <= loop_took || loop_lcfg_ready;
      post_took <= post_took || post_lcfg_ready;
    end
  end

  a_lcfg_held :
  assert property (sched_lcfg_valid && !taken |=> sched_lcfg_valid && $stable(
      {
        sched_lcfg_kind,
        sched_lcfg_in_ch,
        sched_lcfg_out_ch,
        sched_lcfg_w_offset,
        sched_lcfg_in_buf,
        sched_lcfg_in_plane_words,
        sched_lcfg_out_plane_words,
        sched_lcfg_last,
        sched_lcfg_stream,
        sched_lcfg_in_bitmap,
        sched_lcfg_step_words,
        sched_lcfg_first,
        sched_lcfg_out_bitmap,
        sched_lcfg_clamp,
        sched_lcfg_w8,
        sched_lcfg_h_base,
        sched_lcfg_h_live
      }
  ));
  a_lcfg_once :
  assert property (sched_lcfg_valid && taken |=> !sched_lcfg_valid);
  a_lcfg_channels :
  assert property (sched_lcfg_valid |-> sched_lcfg_in_ch inside {[1 : 256]} &&
      sched_lcfg_out_ch inside {[1 : 256]});

  // Ring bitmaps only on streaming convolution rings, and none behind the last layer
  a_lcfg_full_no_ring :
  assert property (sched_lcfg_valid && !sched_lcfg_stream |-> !sched_lcfg_in_bitmap &&
      !sched_lcfg_out_bitmap && sched_lcfg_step_words == 8'd0);
  a_lcfg_bitmap_conv :
  assert property (sched_lcfg_valid && sched_lcfg_in_bitmap |-> sched_lcfg_kind <= 4'd2);
  a_lcfg_last_no_bitmap :
  assert property (sched_lcfg_valid && sched_lcfg_last |-> !sched_lcfg_out_bitmap);
  a_lcfg_step_words :
  assert property (sched_lcfg_valid && sched_lcfg_stream |-> sched_lcfg_step_words != 8'd0);

  // INT8 dense and GRU layers: W8 only on FC and GRU, GATE only and always in
  // a GRU, a GRU only in a stream and never last, and its state slot given
  // to no other layer
  wire lcfg_gru = sched_lcfg_kind == 4'd7;
  a_lcfg_w8_kind :
  assert property (sched_lcfg_valid && sched_lcfg_w8 |-> sched_lcfg_kind == 4'd5 || lcfg_gru);
  a_lcfg_gate_gru :
  assert property (sched_lcfg_valid |-> (sched_lcfg_clamp == 2'd3) == lcfg_gru);
  a_lcfg_gru_post :
  assert property (sched_lcfg_valid && lcfg_gru |-> sched_lcfg_stream && sched_lcfg_w8 &&
      sched_lcfg_out_vector && !sched_lcfg_last && !sched_lcfg_out_bitmap &&
      sched_lcfg_out_ch inside {[1 : 64]});
  a_lcfg_state_gru :
  assert property (sched_lcfg_valid && !lcfg_gru |-> sched_lcfg_h_base == 10'd0 &&
      !sched_lcfg_h_live);
  c_lcfg_gru_live :
  cover property (sched_lcfg_valid && lcfg_gru && sched_lcfg_h_live);
  c_lcfg_gru_start :
  cover property (sched_lcfg_valid && lcfg_gru && !sched_lcfg_h_live);

  // One decision at a time
  logic det_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) det_outstanding <= 1'b0;
    else if (sched_det_start) det_outstanding <= 1'b1;
    else if (det_done) det_outstanding <= 1'b0;
  end

  a_det_one :
  assert property (sched_det_start |-> !det_outstanding);
  a_det_classes :
  assert property (sched_det_start |-> sched_det_nclass inside {[1 : 16]});
  a_det_before_end :
  assert property (sched_hop_done |-> !det_outstanding);

  // Stream errors: after the report nothing but the failing layer itself
  // (already taken by tv_loop) stays offered, no decision starts, and
  // STREAM_BAD follows once before the next model or the hop end
  logic stream_stop;
  logic stop_offer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_stop <= 1'b0;
      stop_offer  <= 1'b0;
    end else if (sched_err_stream) begin
      stream_stop <= 1'b0;
      stop_offer  <= 1'b0;
    end else if (loop_stream_done && loop_stream_err) begin
      stream_stop <= 1'b1;
      stop_offer  <= sched_lcfg_valid && loop_took && !taken;
    end else if (stop_offer && (!sched_lcfg_valid || taken)) begin
      stop_offer <= 1'b0;
    end
  end

  a_stream_no_offer :
  assert property (stream_stop && !stop_offer |-> !sched_lcfg_valid);
  a_stream_no_decision :
  assert property (stream_stop |-> !sched_det_start);
  a_stream_reported :
  assert property (sched_err_stream |-> stream_stop && sched_busy);
  a_stream_pulse :
  assert property (sched_err_stream |=> !sched_err_stream);
  a_stream_before_end :
  assert property (sched_hop_done |-> !stream_stop);
  a_stream_clock :
  assert property (loop_stream_done |-> sched_eng_clk_en);

  c_overrun :
  cover property (sched_err_overrun);
  c_stream_bad :
  cover property (sched_err_stream);
  c_bind_error :
  cover property (sched_err_bind);
  c_model_bad :
  cover property (sched_err_model);
  c_split_accept :
  cover property (sched_lcfg_valid && loop_lcfg_ready && !post_lcfg_ready);

endmodule

module tv_sched_copy_sva (
    input logic clk,
    input logic rst_n,
    input logic new_job,
    input logic load_wait,
    input logic wait_valid,
    input logic job_active,
    input logic wr_valid,
    input logic ring_rvalid,
    input logic rows_done,
    input logic issue_active,
    input logic [2:0] issue_q,
    input logic copy_stream,
    input logic stream_write,
    input logic bitmap_write
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A finished group never finds the waiting slot taken
  a_wait_free :
  assert property (new_job |-> !wait_valid || load_wait);
  a_rows_bounded :
  assert property (rows_done |-> !ring_rvalid);
  a_write_follows_job :
  assert property (wr_valid |-> $past(job_active || stream_write || bitmap_write));
  a_stream_no_job :
  assert property (copy_stream |-> !job_active && !wait_valid);

  // An idle issue walker sits at the start of a group, after reset and after every copy
  a_issue_rest :
  assert property (!issue_active |-> issue_q == 3'd0);

endmodule

bind tv_sched tv_sched_sva u_sched_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .mel_frame_valid           (mel_frame_valid),
    .sched_frame_ack           (sched_frame_ack),
    .sched_copy_hold           (sched_copy_hold),
    .sched_ring_rd_valid       (sched_ring_rd_valid),
    .reg_bind_valid            (reg_bind_valid),
    .reg_bind_model            (reg_bind_model),
    .sched_bound               (sched_bound),
    .sched_pending             (sched_pending),
    .sched_model_slot          (sched_model_slot),
    .sched_busy                (sched_busy),
    .sched_hop_done            (sched_hop_done),
    .sched_err_overrun         (sched_err_overrun),
    .sched_err_bind            (sched_err_bind),
    .sched_err_model           (sched_err_model),
    .sched_err_stream          (sched_err_stream),
    .sched_slot_sel            (sched_slot_sel),
    .sched_slot_req            (sched_slot_req),
    .sched_slot_addr           (sched_slot_addr),
    .dma_slot_gnt              (dma_slot_gnt),
    .sched_copy_wr_valid       (sched_copy_wr_valid),
    .sched_copy_wr_word        (sched_copy_wr_word),
    .sched_eng_clk_en          (sched_eng_clk_en),
    .reg_zero_skip             (reg_zero_skip),
    .sched_zero_skip           (sched_zero_skip),
    .sched_lcfg_valid          (sched_lcfg_valid),
    .loop_lcfg_ready           (loop_lcfg_ready),
    .post_lcfg_ready           (post_lcfg_ready),
    .sched_lcfg_kind           (sched_lcfg_kind),
    .sched_lcfg_in_ch          (sched_lcfg_in_ch),
    .sched_lcfg_out_ch         (sched_lcfg_out_ch),
    .sched_lcfg_w_offset       (sched_lcfg_w_offset),
    .sched_lcfg_in_buf         (sched_lcfg_in_buf),
    .sched_lcfg_in_plane_words (sched_lcfg_in_plane_words),
    .sched_lcfg_out_plane_words(sched_lcfg_out_plane_words),
    .sched_lcfg_last           (sched_lcfg_last),
    .sched_lcfg_stream         (sched_lcfg_stream),
    .sched_lcfg_in_bitmap      (sched_lcfg_in_bitmap),
    .sched_lcfg_step_words     (sched_lcfg_step_words),
    .sched_lcfg_first          (sched_lcfg_first),
    .sched_lcfg_out_bitmap     (sched_lcfg_out_bitmap),
    .sched_lcfg_clamp          (sched_lcfg_clamp),
    .sched_lcfg_out_vector     (sched_lcfg_out_vector),
    .sched_lcfg_w8             (sched_lcfg_w8),
    .sched_lcfg_h_base         (sched_lcfg_h_base),
    .sched_lcfg_h_live         (sched_lcfg_h_live),
    .loop_layer_next           (loop_layer_next),
    .loop_stream_done          (loop_stream_done),
    .loop_stream_err           (loop_stream_err),
    .post_tile_done            (post_tile_done),
    .post_layer_done           (post_layer_done),
    .sched_rd_wm_tiles         (sched_rd_wm_tiles),
    .sched_rd_wm_all           (sched_rd_wm_all),
    .loop_mb_layer_next        (loop_mb_layer_next),
    .sched_mb_wm_tiles         (sched_mb_wm_tiles),
    .sched_mb_wm_all           (sched_mb_wm_all),
    .model_select              (model_select),
    .sched_det_start           (sched_det_start),
    .sched_det_nclass          (sched_det_nclass),
    .sched_det_clear           (sched_det_clear),
    .det_done                  (det_done)
);

bind tv_sched_copy tv_sched_copy_sva u_copy_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .new_job     (new_job),
    .load_wait   (load_wait),
    .wait_valid  (wait_valid),
    .job_active  (job_active),
    .wr_valid    (wr_valid),
    .ring_rvalid (ring_rvalid),
    .rows_done   (rows_done),
    .issue_active(issue_active),
    .issue_q     (issue_q),
    .copy_stream (copy_stream),
    .stream_write(stream_write),
    .bitmap_write(bitmap_write)
);

// Layer 0's bitmap word in a streaming copy: written exactly once when its
// ring carries bitmaps, in the cycle after the step and at the next word,
// with bit 0 set when every newest-frame byte that arrived was zero. The
// frame is tracked from the ring rows, not from the step word.
module tv_sched_bitmap_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic         stream,
    input logic         bitmap,
    input logic [  9:0] base,
    input logic         ring_rvalid,
    input logic [511:0] ring_rdata,
    input logic         wr_valid,
    input logic [  9:0] wr_word,
    input logic [511:0] wr_data,
    input logic         busy,
    input logic         zero
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic       in_stream;
  logic       want_bitmap;
  logic       frame_live;
  logic [9:0] step_word;
  int         step_writes;
  int         bitmap_writes;

  wire        step_write = in_stream && wr_valid && (wr_word == step_word);
  wire        bitmap_write = in_stream && wr_valid && (wr_word == step_word + 10'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stream <= 1'b0;
      want_bitmap <= 1'b0;
      frame_live <= 1'b0;
      step_word <= 10'd0;
      step_writes <= 0;
      bitmap_writes <= 0;
    end else if (start) begin
      in_stream <= stream;
      want_bitmap <= stream && bitmap;
      frame_live <= 1'b0;
      step_word <= base;
      step_writes <= 0;
      bitmap_writes <= 0;
    end else begin
      if (in_stream && ring_rvalid && ring_rdata[511:504] != 8'd0) frame_live <= 1'b1;
      if (step_write) step_writes <= step_writes + 1;
      if (bitmap_write) bitmap_writes <= bitmap_writes + 1;
    end
  end

  a_stream_words :
  assert property (in_stream && wr_valid |-> step_write || bitmap_write);
  a_step_once :
  assert property (step_write |-> step_writes == 0);
  a_bitmap_wanted :
  assert property (bitmap_write |-> want_bitmap && bitmap_writes == 0);
  a_bitmap_after_step :
  assert property (bitmap_write |-> $past(step_write));
  a_bitmap_value :
  assert property (bitmap_write |-> wr_data == {511'd0, !frame_live});
  a_copy_writes :
  assert property (in_stream && $fell(
      busy
  ) |-> step_writes == 1 && bitmap_writes == (want_bitmap ? 1 : 0));

  // sched_copy_zero moves only with a streaming step and shows its frame
  a_zero_with_step :
  assert property (step_write |-> zero == !frame_live);
  a_zero_held :
  assert property ($changed(zero) |-> step_write);

  c_bitmap_zero :
  cover property (bitmap_write && wr_data[0]);
  c_bitmap_live :
  cover property (bitmap_write && !wr_data[0]);

endmodule

bind tv_sched_copy tv_sched_bitmap_sva u_bitmap_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .stream     (stream),
    .bitmap     (bitmap),
    .base       (base),
    .ring_rvalid(ring_rvalid),
    .ring_rdata (ring_rdata),
    .wr_valid   (wr_valid),
    .wr_word    (wr_word),
    .wr_data    (wr_data),
    .busy       (busy),
    .zero       (zero)
);

// Slot protection: a running model reads its own bound slot, and every slot
// in use shows in sched_slot_busy
module tv_sched_slots_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] sched_bound,
    input logic [1:0] sched_pending,
    input logic [3:0] sched_model_slot,
    input logic [2:0] sched_slot_busy,
    input logic       sched_busy,
    input logic [1:0] sched_slot_sel,
    input logic       sched_slot_req,
    input logic       model_active,
    input logic       bind_phase,
    input logic       bind_wait,
    input logic       sched_idle,
    input logic       hop_start,
    input logic       sched_err_bind,
    input logic [1:0] sched_det_clear,
    input logic       model
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [1:0] run_slot = model ? sched_model_slot[3:2] : sched_model_slot[1:0];

  a_running_bound :
  assert property (model_active |-> sched_busy && sched_bound[model] && sched_slot_sel == run_slot);
  a_read_running :
  assert property (sched_slot_req |-> model_active || bind_phase);
  a_bound_at_start :
  assert property (($changed(sched_bound) || $changed(sched_model_slot)) |-> $past(hop_start));
  a_bind_error_at_start :
  assert property (sched_err_bind |-> $past(hop_start));
  a_clear_at_start :
  assert property (|sched_det_clear |-> $past(hop_start));
  a_bind_before_models :
  assert property (bind_phase |-> !model_active);
  a_bind_wait_in_hop :
  assert property (bind_wait |-> sched_busy);
  a_bind_read_between_hops :
  assert property (bind_phase |-> sched_idle || bind_wait);
  a_bound_busy0 :
  assert property (sched_bound[0] && sched_model_slot[1:0] != 2'd3 |->
      sched_slot_busy[sched_model_slot[1:0]]);
  a_bound_busy1 :
  assert property (sched_bound[1] && sched_model_slot[3:2] != 2'd3 |->
      sched_slot_busy[sched_model_slot[3:2]]);

endmodule

bind tv_sched tv_sched_slots_sva u_sched_slots_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_bound     (sched_bound),
    .sched_pending   (sched_pending),
    .sched_model_slot(sched_model_slot),
    .sched_slot_busy (sched_slot_busy),
    .sched_busy      (sched_busy),
    .sched_slot_sel  (sched_slot_sel),
    .sched_slot_req  (sched_slot_req),
    .model_active    (model_active),
    .bind_phase      (bind_busy),
    .bind_wait       (state == TV_SCHED_BIND),
    .sched_idle      (state == TV_SCHED_IDLE),
    .hop_start       (hop_start),
    .sched_err_bind  (sched_err_bind),
    .sched_det_clear (sched_det_clear),
    .model           (model)
);

// Pending binds and a header read keep their slot busy
module tv_sched_bind_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] pending,
    input logic [2:0] slot_busy,
    input logic [1:0] pend_slot0,
    input logic [1:0] pend_slot1,
    input logic       read_req,
    input logic [1:0] read_slot,
    input logic       busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_pending_busy0 :
  assert property (pending[0] && pend_slot0 != 2'd3 |-> slot_busy[pend_slot0]);
  a_pending_busy1 :
  assert property (pending[1] && pend_slot1 != 2'd3 |-> slot_busy[pend_slot1]);
  a_checked_busy :
  assert property (read_req |-> read_slot != 2'd3 && slot_busy[read_slot] && busy);

  c_bind_read :
  cover property (read_req);

endmodule

bind tv_sched_bind tv_sched_bind_sva u_bind_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .pending   (pending),
    .slot_busy (slot_busy),
    .pend_slot0(pend_slot[0]),
    .pend_slot1(pend_slot[1]),
    .read_req  (read_req),
    .read_slot (read_slot),
    .busy      (busy)
);

// Warm-up decisions of a streaming model carry sched_det_warm
module tv_sched_warm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        hand_done,
    input logic        sched_lcfg_last,
    input logic        stream,
    input logic [15:0] hop_count,
    input logic [15:0] warmup,
    input logic        sched_det_start,
    input logic        sched_det_warm
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic warm_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_expected <= 1'b0;
    else if (hand_done && sched_lcfg_last) warm_expected <= stream && (hop_count < warmup);
  end

  a_warm_start :
  assert property (sched_det_start |-> sched_det_warm == warm_expected);

  c_warm_start :
  cover property (sched_det_start && sched_det_warm);

endmodule

bind tv_sched tv_sched_warm_sva u_warm_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .hand_done      (hand_done),
    .sched_lcfg_last(sched_lcfg_last),
    .stream         (stream),
    .hop_count      (hop_count),
    .warmup         (warmup),
    .sched_det_start(sched_det_start),
    .sched_det_warm (sched_det_warm)
);
