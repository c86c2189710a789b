// Protocol checks for tv_loop, bound to every instance
module tv_loop_sva (
    input logic clk,
    input logic rst_n,
    input logic sched_lcfg_valid,
    input logic loop_lcfg_ready,
    input logic loop_layer_next,
    input logic [3:0] sched_lcfg_kind,
    input logic [2:0] sched_lcfg_kh,
    input logic [2:0] sched_lcfg_kw,
    input logic sched_lcfg_sy2,
    input logic sched_lcfg_sx2,
    input logic [2:0] sched_lcfg_pad_y,
    input logic [2:0] sched_lcfg_pad_x,
    input logic [8:0] sched_lcfg_in_ch,
    input logic [8:0] sched_lcfg_out_ch,
    input logic [15:0] sched_lcfg_w_offset,
    input logic [15:0] sched_lcfg_w_bytes,
    input logic sched_lcfg_w8,
    input logic [9:0] sched_lcfg_h_base,
    input logic sched_lcfg_h_live,
    input logic sched_lcfg_in_buf,
    input logic [1:0] sched_lcfg_in_ly,
    input logic [1:0] sched_lcfg_in_lx,
    input logic [1:0] sched_lcfg_out_lx,
    input logic [5:0] sched_lcfg_sub_rows,
    input logic [2:0] sched_lcfg_pitch_log2,
    input logic [5:0] sched_lcfg_sub_words,
    input logic [9:0] sched_lcfg_in_plane_words,
    input logic [9:0] sched_lcfg_out_plane_words,
    input logic [9:0] sched_lcfg_in_base,
    input logic sched_lcfg_stream,
    input logic [49:0] sched_lcfg_tap_base,
    input logic [4:0] sched_lcfg_tap_live,
    input logic sched_lcfg_in_bitmap,
    input logic [7:0] sched_lcfg_step_words,
    input logic sched_lcfg_first,
    input logic sched_copy_zero,
    input logic [255:0] post_step_zero,
    input logic [6:0] sched_lcfg_ring_steps,
    input logic sched_rd_wm_all,
    input logic sched_zero_skip,
    input logic loop_mb_layer_next,
    input logic [9:0] sched_mb_wm_tiles,
    input logic sched_mb_wm_all,
    input logic loop_zf_buf,
    input logic [9:0] loop_zf_word,
    input logic loop_zb_valid,
    input logic act_zb_ready,
    input logic loop_zb_buf,
    input logic [9:0] loop_zb_word,
    input logic act_zb_valid,
    input logic [255:0] act_zb_bits,
    input logic loop_stream_done,
    input logic loop_stream_err,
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
    input logic layer_done,
    input logic [2:0] slot_valid,
    input logic [1:0] pass_slot,
    input logic pass_advance,
    input logic wdec_term_valid,
    input logic loop_term_ready,
    input logic wdec_check_valid,
    input logic wdec_check_err,
    input logic col_stall,
    input logic loop_rd_valid,
    input logic act_rd_ready,
    input logic loop_rd_buf,
    input logic [9:0] loop_rd_word,
    input logic [5:0] loop_rd_offset,
    input logic [63:0] loop_rd_mask,
    input logic loop_rd_bcast,
    input logic [353:0] loop_rd_tag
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

  // Read port holds until taken
  property p_read_hold;
    loop_rd_valid && !act_rd_ready |=> loop_rd_valid && $stable(
        {loop_rd_buf, loop_rd_word, loop_rd_offset, loop_rd_mask, loop_rd_bcast, loop_rd_tag}
    );
  endproperty
  a_read_hold :
  assert property (p_read_hold);

  // Frozen while the column stalls
  a_stall_no_term :
  assert property (col_stall |-> !loop_term_ready);
  a_stall_no_read :
  assert property (col_stall |-> !act_rd_ready);
  a_stall_freeze :
  assert property (col_stall && loop_rd_valid |=> loop_rd_valid);

  // Pass request holds until taken
  a_pass_hold :
  assert property (loop_pass_valid && !wdec_pass_ready |=> loop_pass_valid && $stable(
      {loop_pass_kind, loop_pass_w_offset, loop_pass_w_bytes, loop_pass_taps, loop_pass_in_ch, loop_pass_out_ch,
       loop_pass_dead, loop_pass_first, loop_pass_w8, loop_pass_h_ch, loop_pass_dead_h}
  ));

  // Tokens read nothing
  a_eop_masked :
  assert property (loop_rd_valid && loop_rd_tag[0] |-> &loop_rd_mask);

  // One config per valid assertion
  a_config_once :
  assert property (sched_lcfg_valid && loop_lcfg_ready |=> !loop_lcfg_ready);

  // A new layer reaches the port only after the old one has left it
  a_layer_next_moves :
  assert property (loop_layer_next |-> !col_stall && (!loop_rd_valid || act_rd_ready));

  // One stream report per accepted layer, in layer order. We keep the layers
  // not yet reported, at most the three held ones, in a small ring, with the
  // check result of each convolution once it has come.
  logic [3:0] unreported_kind[4];
  logic unreported_checked[4];
  logic unreported_aged[4];
  logic unreported_err[4];
  logic [1:0] accept_slot, report_slot;
  logic [2:0] unreported;
  logic signed [3:0] port_lead;  // layers seen at the port minus reports
  logic [7:0] report_index, head_index;
  wire lcfg_take = sched_lcfg_valid && loop_lcfg_ready;
  wire [3:0] report_kind = unreported_kind[report_slot];
  wire report_has_stream = report_kind <= 4'd2;
  wire report_checked = unreported_checked[report_slot];
  wire signed [7:0] report_lead = report_index - head_index;

  // Checks come in pass order, so each one belongs to the oldest
  // convolution in the ring that has none yet
  logic check_found;
  logic [1:0] check_slot;

  always_comb begin
    check_found = 1'b0;
    check_slot  = report_slot;
    for (int k = 0; k < 4; k++) begin
      if (!check_found && 3'(k) < unreported && unreported_kind[report_slot+2'(k)] <= 4'd2 &&
          !unreported_checked[report_slot+2'(k)]) begin
        check_found = 1'b1;
        check_slot  = report_slot + 2'(k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_slot  <= '0;
      report_slot  <= '0;
      unreported   <= '0;
      port_lead    <= '0;
      report_index <= '0;
      head_index   <= '0;
    end else begin
      for (int k = 0; k < 4; k++) unreported_aged[k] <= unreported_checked[k];
      if (lcfg_take) begin
        unreported_kind[accept_slot] <= sched_lcfg_kind;
        unreported_checked[accept_slot] <= 1'b0;
        unreported_aged[accept_slot] <= 1'b0;
        accept_slot <= accept_slot + 2'd1;
      end
      if (wdec_check_valid && check_found) begin
        unreported_checked[check_slot] <= 1'b1;
        unreported_err[check_slot] <= wdec_check_err;
      end
      if (loop_stream_done) begin
        report_slot <= report_slot + 2'd1;
      end
      unreported   <= unreported + lcfg_take - loop_stream_done;
      port_lead    <= port_lead + 4'(loop_layer_next) - 4'(loop_stream_done);
      report_index <= report_index + 8'(loop_stream_done);
      head_index   <= head_index + 8'(layer_done);
    end
  end

  a_stream_owed :
  assert property (loop_stream_done |-> unreported != 0);
  a_stream_err_with_done :
  assert property (loop_stream_err |-> loop_stream_done);
  a_stream_err_kind :
  assert property (loop_stream_done && loop_stream_err |-> report_has_stream);
  a_stream_ring :
  assert property (unreported <= 3'd3);
  // A layer's first read reaches the port only after the layer before it
  // has reported
  a_stream_before_next :
  assert property (loop_layer_next |-> port_lead <= 0);

  // A check pulse belongs to an accepted convolution still to report
  a_check_owed :
  assert property (wdec_check_valid |-> check_found);

  // The oldest unreported layer is a convolution whose check came in an
  // earlier cycle exactly when it reports now, with the check's flag. A
  // second layer due in the same cycle would be lost, and the next cycle
  // would then miss its report.
  a_report_checked :
  assert property (loop_stream_done && report_has_stream |-> report_checked);
  a_report_due :
  assert property (unreported != 0 && report_has_stream && report_checked |-> loop_stream_done);
  a_report_err :
  assert property (loop_stream_done && report_has_stream |-> loop_stream_err == unreported_err[report_slot]);
  // The other kinds report as the head layer of the term stream
  a_report_plain_head :
  assert property (loop_stream_done && !report_has_stream |-> $past(head_index) == report_index);

  // A convolution that reports while an earlier layer still streams, and
  // one whose check came before the layer ahead of it had reported
  c_report_ahead :
  cover property (loop_stream_done && report_has_stream && report_lead > 0);
  c_report_held :
  cover property (loop_stream_done && report_has_stream && unreported_aged[report_slot]);
  // A convolution reporting from slot 2, two layers behind the head
  c_report_slot2 :
  cover property (loop_stream_done && report_has_stream && 8'(report_index - $past(head_index)) == 8'd2);

  // Layer slots. A layer is held from its config's take to its layer_done,
  // at most three at a time, in slots 0 up with the head in slot 0. The
  // pass side sits on the head or on one of the two layers after it.
  logic [7:0] accept_index, pass_index;
  logic config_taken;
  wire [7:0] held = accept_index - head_index;
  wire [7:0] pass_lead = pass_index - head_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_index <= '0;
      pass_index   <= '0;
      config_taken <= 1'b0;
    end else begin
      accept_index <= accept_index + 8'(lcfg_take);
      pass_index   <= pass_index + 8'(pass_advance);
      config_taken <= sched_lcfg_valid && (config_taken || lcfg_take);
    end
  end

  a_slots_held :
  assert property (held <= 8'd3);
  a_slots_valid :
  assert property (slot_valid == 3'((4'd1 << held) - 4'd1));
  a_config_ready :
  assert property (loop_lcfg_ready == (held != 8'd3 && !config_taken));

  a_pass_lead :
  assert property (pass_lead <= 8'd2);
  a_pass_slot :
  assert property (pass_slot == 2'(pass_lead));
  a_pass_held :
  assert property (pass_advance |-> pass_index != accept_index);
  // The head's layer_done finds the pass side gone or leaving
  a_pass_side_left :
  assert property (layer_done |-> pass_lead != 8'd0 || pass_advance);

  c_config_slot2 :
  cover property (lcfg_take && held == 8'd2);

  // Streaming layers at the port. A read can trail the newest accepted
  // layer by the three held layers and four pipeline stages, so we keep the
  // configs of the last eight layers and follow loop_layer_next.
  typedef struct packed {
    logic stream;
    logic [3:0] kind;
    logic [5:0] rows;
    logic [4:0] live;
    logic [6:0] steps;
    logic [6:0] units;
    logic [9:0] h_base;
    logic h_live;
    logic [9:0] x_base;
    logic [8:0] x_count;
  } layer_info_t;
  layer_info_t layer_info[8];
  logic [2:0] info_slot, port_slot;
  logic [3:0] info_pending;  // accepted layers not yet at the port
  layer_info_t port_info;
  logic [6:0] tpool_step;
  wire [4:0] kw_taps = 5'((6'd1 << sched_lcfg_kw) - 6'd1);
  wire port_term = loop_rd_valid && !loop_rd_tag[0];
  wire port_line = port_info.stream && port_info.kind <= 4'd4;
  wire port_tap = port_info.stream && port_info.kind <= 4'd3;
  wire port_tpool = port_info.kind == 4'd6;
  wire [6:0] read_step = loop_rd_tag[4] ? 7'd0 : tpool_step;
  wire [63:0] line_lanes = (64'd1 << port_info.rows) - 64'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_slot    <= '0;
      port_slot    <= '0;
      info_pending <= '0;
      port_info    <= '0;
      tpool_step   <= '0;
    end else begin
      if (lcfg_take) begin
        layer_info[info_slot] <= '{sched_lcfg_stream, sched_lcfg_kind, sched_lcfg_sub_rows,
                                   sched_lcfg_tap_live & kw_taps, sched_lcfg_ring_steps, sched_lcfg_out_ch[6:0],
                                   sched_lcfg_h_base, sched_lcfg_h_live, sched_lcfg_in_base, sched_lcfg_in_ch};
        info_slot <= info_slot + 3'd1;
      end
      if (loop_layer_next) begin
        port_info <= layer_info[port_slot];
        port_slot <= port_slot + 3'd1;
      end
      info_pending <= info_pending + 4'(lcfg_take) - 4'(loop_layer_next);
      if (port_term && act_rd_ready) begin
        tpool_step <= read_step + 7'd1;
      end
    end
  end

  a_stream_layers_fit :
  assert property (lcfg_take |-> info_pending < 4'd8);
  // Lanes past R0 of a segment line never read
  a_stream_rows_masked :
  assert property (port_term && port_line |-> &(loop_rd_mask | line_lanes));
  // A layer whose kernel columns all lie before the stream start reads nothing
  a_stream_dead_taps :
  assert property (port_term && port_tap && port_info.live == 5'd0 |-> &loop_rd_mask);
  // TPOOL steps before the stream start read nothing
  a_tpool_dead_step :
  assert property (port_term && port_tpool && read_step >= port_info.steps |-> &loop_rd_mask);
  a_tpool_word_read :
  assert property (port_term && port_tpool |-> !loop_rd_bcast && loop_rd_offset == 6'd0);
  // Streaming reads wait for the producer layer to finish
  a_stream_barrier :
  assert property (port_term && port_info.stream |-> sched_rd_wm_all);

  // GRU layers at the port. The tag's tile field carries the pass number,
  // so the reads of a GRU step must go through the state, R, Z, NH and NX
  // passes in that order, each closed by its token, and the layer must end
  // on the NX token.
  localparam logic [3:0] KindGru = 4'd7;
  logic [2:0] gru_pass;
  wire port_gru = port_info.kind == KindGru;
  wire port_take = loop_rd_valid && act_rd_ready;
  wire [2:0] gru_seen = gru_pass + 3'(port_take && loop_rd_tag[0]);
  wire [63:0] unit_lanes = (64'd1 << port_info.units) - 64'd1;
  wire gru_state_read = port_term && port_gru && loop_rd_tag[23:14] == 10'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gru_pass <= '0;
    end else if (loop_layer_next) begin
      gru_pass <= '0;
    end else if (port_take && loop_rd_tag[0] && port_gru) begin
      gru_pass <= gru_seen;
    end
  end

  a_gru_pass_order :
  assert property (loop_rd_valid && port_gru |-> gru_pass <= 3'd4 && loop_rd_tag[23:14] == 10'(gru_pass));
  a_gru_layer_end :
  assert property (loop_layer_next && port_gru |-> gru_seen == 3'd5);
  // Lanes are units, and the state word reads as zero before the start
  a_gru_units :
  assert property (port_term && port_gru |-> &(loop_rd_mask | unit_lanes));
  a_gru_state_read :
  assert property (gru_state_read |-> loop_rd_word == port_info.h_base && !loop_rd_bcast &&
                   loop_rd_tag[4] && loop_rd_tag[5]);
  a_gru_state_masked :
  assert property (gru_state_read && !port_info.h_live |-> &loop_rd_mask);
  // The testbench draws in_base and h_base independently, so an x read
  // may share the state word
  wire [9:0] x_offset = loop_rd_word - port_info.x_base;
  wire x_word = {x_offset, 6'd0} < {1'b0, port_info.x_count} + 16'd63;
  a_gru_h_masked :
  assert property (port_term && port_gru && !port_info.h_live && loop_rd_word == port_info.h_base &&
                   !x_word |-> &loop_rd_mask);
  a_gru_element :
  assert property (port_term && port_gru && !gru_state_read |-> loop_rd_bcast);

  c_gru_state_masked :
  cover property (port_take && gru_state_read && !port_info.h_live);
  c_gru_h_masked :
  cover property (port_take && port_term && port_gru && !gru_state_read && !port_info.h_live &&
                  loop_rd_word == port_info.h_base);
  c_gru_layer_end :
  cover property (loop_layer_next && port_gru);

  // Dead-input masks. We follow the builder's layer through
  // loop_mb_layer_next, as tv_sched does for the builder watermark, and keep
  // the configs accepted but not yet begun in a small ring. At most two wait
  // there, because the builder begins the pass side's layer as soon as it
  // is held.
  typedef struct packed {
    logic stream;
    logic [3:0] kind;
    logic [2:0] kh;
    logic [2:0] kw;
    logic sy2;
    logic sx2;
    logic [2:0] pad_y;
    logic [2:0] pad_x;
    logic [8:0] in_ch;
    logic in_buf;
    logic [1:0] in_ly;
    logic [1:0] in_lx;
    logic [1:0] out_lx;
    logic [2:0] pitch_log2;
    logic [5:0] sub_words;
    logic [9:0] in_pw;
    logic [9:0] in_base;
    logic in_bitmap;
    logic first;
    logic [7:0] step_words;
    logic [49:0] tap_base;
    logic [4:0] tap_live;
    logic [8:0] out_ch;
    logic [9:0] out_pw;
    logic [15:0] w_offset;
    logic [15:0] w_bytes;
    logic w8;
    logic [9:0] h_base;
    logic h_live;
  } mask_info_t;
  mask_info_t mask_info[4];
  mask_info_t mask_layer;
  mask_info_t mask_now;
  mask_info_t mask_after;
  logic [1:0] mask_in_slot, mask_out_slot;
  logic [2:0] mask_owed;
  logic [9:0] mask_taken;
  logic [7:0] mb_index;
  wire pass_take = loop_pass_valid && wdec_pass_ready;

  function automatic logic [9:0] layer_passes(mask_info_t l);
    if (l.kind <= 4'd2) return l.out_pw;
    if (l.kind == 4'd5) return 10'd1;
    if (l.kind == 4'd7) return 10'd4;
    return 10'd0;
  endfunction

  // Early request. While the builder owes the final mask of its layer and
  // every request of that layer is taken, the next accepted layer sends its
  // first request when it is a streaming convolution with bitmap words.
  // Once on offer it holds until taken, and the final mask waits for the
  // take, so the builder never begins that layer while it is still on offer.
  // early_seen holds the take until the builder begins the layer, which then
  // counts its first request as taken at the begin.
  logic builder_owed;
  logic early_seen;
  logic early_up;
  wire [9:0] taken_now = loop_mb_layer_next ? 10'(early_seen) : mask_taken;
  wire after_stream = sched_zero_skip && mask_after.kind <= 4'd2 && mask_after.stream && mask_after.in_bitmap &&
      mask_after.out_pw != 10'd0;
  wire early_due = !early_seen && !loop_mb_layer_next && (early_up || (builder_owed &&
      mask_taken == layer_passes(mask_layer) && mask_owed != 3'd0 && after_stream));
  wire own_take = pass_take && !early_due;
  wire builder_owed_now = builder_owed || (loop_mb_layer_next && early_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_in_slot  <= '0;
      mask_out_slot <= '0;
      mask_owed     <= '0;
      mask_layer    <= '0;
      mask_taken    <= '0;
      mb_index      <= '0;
    end else begin
      if (lcfg_take) begin
        mask_info[mask_in_slot] <= '{sched_lcfg_stream, sched_lcfg_kind, sched_lcfg_kh, sched_lcfg_kw,
                                     sched_lcfg_sy2, sched_lcfg_sx2, sched_lcfg_pad_y, sched_lcfg_pad_x,
                                     sched_lcfg_in_ch, sched_lcfg_in_buf, sched_lcfg_in_ly, sched_lcfg_in_lx,
                                     sched_lcfg_out_lx, sched_lcfg_pitch_log2, sched_lcfg_sub_words,
                                     sched_lcfg_in_plane_words, sched_lcfg_in_base, sched_lcfg_in_bitmap,
                                     sched_lcfg_first, sched_lcfg_step_words, sched_lcfg_tap_base,
                                     sched_lcfg_tap_live, sched_lcfg_out_ch, sched_lcfg_out_plane_words,
                                     sched_lcfg_w_offset, sched_lcfg_w_bytes, sched_lcfg_w8, sched_lcfg_h_base,
                                     sched_lcfg_h_live};
        mask_in_slot <= mask_in_slot + 2'd1;
      end
      if (loop_mb_layer_next) begin
        mask_layer    <= mask_info[mask_out_slot];
        mask_out_slot <= mask_out_slot + 2'd1;
      end
      mask_owed  <= mask_owed + 3'(lcfg_take) - 3'(loop_mb_layer_next);
      mask_taken <= taken_now + 10'(own_take);
      mb_index   <= mb_index + 8'(loop_mb_layer_next);
    end
  end

  assign mask_now = loop_mb_layer_next ? mask_info[mask_out_slot] : mask_layer;
  assign mask_after = mask_info[mask_out_slot];
  wire [255:0] after_all = (256'd1 << mask_after.in_ch) - 256'd1;
  wire mask_conv = mask_now.kind <= 4'd2;
  wire mask_plane = sched_zero_skip && mask_conv && !mask_now.stream;
  wire mask_vector = sched_zero_skip && mask_now.kind == 4'd5;
  wire mask_stream = sched_zero_skip && mask_conv && mask_now.stream && mask_now.in_bitmap;
  wire mask_gru = sched_zero_skip && mask_now.kind == KindGru;
  wire [255:0] mask_all = (256'd1 << loop_pass_in_ch) - 256'd1;

  // Streaming masks. We list the older live columns of the builder's layer
  // when it begins, follow its bitmap reads in rising column order, and
  // AND the bitmaps that come back. The newest column's bits are exact from
  // the barrier until the first request is taken, so we add them there.
  logic [4:0] bitmap_left;
  logic [255:0] bitmap_and;
  logic first_pending;
  logic [255:0] layer_mask;
  logic [2:0] bitmap_kx;
  wire [4:0] next_older = mask_after.tap_live & 5'((6'd1 << (mask_after.kw - 3'd1)) - 6'd1);
  wire request_first = first_pending || (loop_mb_layer_next && !early_seen);
  wire newest_live = mask_now.tap_live[mask_now.kw-3'd1];
  wire [255:0] newest_bits = !newest_live ? '1 : mask_now.first ? 256'(sched_copy_zero) : post_step_zero;
  wire [9:0] bitmap_word = 10'(mask_now.tap_base[10*bitmap_kx+:10] + mask_now.step_words);

  always_comb begin
    bitmap_kx = '0;
    for (int k = 4; k >= 0; k--) if (bitmap_left[k]) bitmap_kx = 3'(k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_left   <= '0;
      bitmap_and    <= '0;
      first_pending <= 1'b0;
      builder_owed  <= 1'b0;
      early_seen    <= 1'b0;
      early_up      <= 1'b0;
    end else begin
      if (loop_mb_layer_next) begin
        bitmap_left <= next_older;
        bitmap_and  <= after_all;
      end else begin
        if (loop_zb_valid && act_zb_ready && mask_stream) bitmap_left[bitmap_kx] <= 1'b0;
        if (act_zb_valid && mask_stream) bitmap_and <= bitmap_and & act_zb_bits;
      end
      first_pending <= request_first && !own_take;
      if (own_take && request_first && !loop_pass_late) layer_mask <= loop_pass_dead;
      if (loop_mask_valid && loop_mask_final) layer_mask <= loop_mask_dead;
      if ((own_take && loop_pass_late) || (loop_mb_layer_next && early_seen)) builder_owed <= 1'b1;
      else if (loop_mask_valid && loop_mask_final) builder_owed <= 1'b0;
      if (loop_mb_layer_next) early_seen <= 1'b0;
      else if (pass_take && early_due) early_seen <= 1'b1;
      early_up <= early_due && !pass_take;
    end
  end

  // Words of a channel's plane that pass t reads: both words of every tap's
  // run that lie in the plane
  function automatic logic [767:0] word_set(mask_info_t l, int t);
    logic [767:0] set;
    int j, sub_plane, py, px, qy, qx, run, word;
    set = '0;
    j = t % int'(l.sub_words);
    sub_plane = t / int'(l.sub_words);
    py = sub_plane >> l.out_lx;
    px = sub_plane & ((1 << l.out_lx) - 1);
    for (int tap = 0; tap < int'(l.kh) * int'(l.kw); tap++) begin
      qy = (l.sy2 ? 2 * py : py) + tap / int'(l.kw) - int'(l.pad_y);
      qx = (l.sx2 ? 2 * px : px) + tap % int'(l.kw) - int'(l.pad_x);
      sub_plane = ((qy & ((1 << l.in_ly) - 1)) << l.in_lx) + (qx & ((1 << l.in_lx) - 1));
      run = 64 * (sub_plane * int'(l.sub_words) + j) + (qy >>> l.in_ly) * (1 << l.pitch_log2) + (qx >>> l.in_lx);
      word = run >>> 6;
      if (word >= 0 && word < int'(l.in_pw)) set[word] = 1'b1;
      if ((run & 63) != 0 && word + 1 >= 0 && word + 1 < int'(l.in_pw)) set[word+1] = 1'b1;
    end
    return set;
  endfunction

  // A flag window read (any word address but the resting one, 1023) may
  // cover a word of the pass's word set only below the builder watermark.
  // The pass being built is the one after the request on offer.
  logic zf_early, zf_at_watermark;
  logic [767:0] zf_set;
  int zf_high, zf_rel, zf_word;

  always_comb begin
    zf_early = 1'b0;
    zf_at_watermark = 1'b0;
    zf_high = -1;
    zf_set = '0;
    if (loop_zf_word != 10'h3ff && mask_plane) begin
      zf_set = word_set(mask_now, int'(taken_now) + int'(loop_pass_valid));
      for (int k = 0; k < 64; k++) begin
        zf_word = int'(loop_zf_word) + k;
        zf_rel = (zf_word - int'(mask_now.in_base) + 1024) % 1024;
        if (zf_word <= 767 && loop_zf_buf == mask_now.in_buf && zf_rel < int'(mask_now.in_ch) * int'(mask_now.in_pw)
            && zf_set[zf_rel%int'(mask_now.in_pw)]) begin
          zf_high = zf_rel % int'(mask_now.in_pw);
          if (!sched_mb_wm_all && zf_high >= int'(sched_mb_wm_tiles)) zf_early = 1'b1;
        end
      end
      zf_at_watermark = zf_high >= 0 && !sched_mb_wm_all && zf_high == int'(sched_mb_wm_tiles) - 1;
    end
  end

  // Mask fields
  a_mask_in_ch :
  assert property (loop_pass_valid |-> (loop_pass_dead & ~mask_all) == '0);
  a_mask_skip_off :
  assert property (loop_pass_valid && !sched_zero_skip |-> loop_pass_dead == '0);
  a_mask_stream :
  assert property (loop_pass_valid && !early_due && mask_now.stream && mask_conv && !mask_stream |->
                   loop_pass_dead == '0);

  // Every other request is one of the builder's layer, with its fields
  a_request_owed :
  assert property (loop_pass_valid && !early_due |-> taken_now < layer_passes(mask_now));
  a_request_layer :
  assert property (loop_pass_valid && !early_due |-> loop_pass_kind == mask_now.kind &&
                   loop_pass_w_bytes == mask_now.w_bytes && loop_pass_taps == 5'(mask_now.kh) * 5'(mask_now.kw) &&
                   loop_pass_out_ch == mask_now.out_ch && (mask_now.kind == KindGru ||
                   (loop_pass_in_ch == mask_now.in_ch && loop_pass_w_offset == mask_now.w_offset)));

  // The early request goes out at once, late and first, with every channel
  // below IN_CH in doubt and the fields of its own layer. A second request
  // of that layer before the builder begins it fails a_request_owed.
  a_early_request :
  assert property (early_due |-> loop_pass_valid && loop_pass_late && loop_pass_first &&
                   loop_pass_kind == mask_after.kind && loop_pass_w_offset == mask_after.w_offset &&
                   loop_pass_w_bytes == mask_after.w_bytes && loop_pass_taps == 5'(mask_after.kh) * 5'(mask_after.kw) &&
                   loop_pass_in_ch == mask_after.in_ch && loop_pass_out_ch == mask_after.out_ch &&
                   loop_pass_dead == after_all && !loop_pass_w8 && loop_pass_h_ch == '0 && loop_pass_dead_h == '0);
  // The final mask of the builder's layer never goes while an early request
  // is on offer
  a_early_mask_wait :
  assert property (early_due |-> !(loop_mask_valid && loop_mask_final));
  a_early_before_begin :
  assert property (early_up |-> !loop_mb_layer_next);
  // At most two requests owe late masks, the builder's first and the early one
  a_late_two :
  assert property (pass_take && loop_pass_late |-> !(builder_owed && early_seen));

  c_early_taken :
  cover property (pass_take && early_due);
  c_two_owed :
  cover property (builder_owed && early_seen);
  c_request_slot2 :
  cover property (pass_take && pass_lead == 8'd2);

  // First-pass mark, and one mask for every pass of a streaming layer
  a_pass_first :
  assert property (loop_pass_valid |-> loop_pass_first == (request_first || early_due));
  a_stream_mask :
  assert property (loop_pass_valid && request_first && mask_stream && !loop_pass_late |->
                   bitmap_left == '0 && loop_pass_dead == (bitmap_and & newest_bits & mask_all));

  // A late request offers every channel as possibly dead. After the take,
  // the AND of the older columns may follow before the barrier, and the final
  // mask follows once, from the finished bitmaps and the newest bits behind
  // an open barrier. The builder stays on the layer until then. Late masks
  // belong to the builder's layer, so those of an early request come only
  // after the final mask of the layer before.
  a_late_first :
  assert property (loop_pass_valid && loop_pass_late && !early_due |->
                   request_first && mask_stream && loop_pass_dead == mask_all);
  a_late_owed :
  assert property (loop_mask_valid |-> builder_owed);
  a_late_mask :
  assert property (loop_mask_valid && loop_mask_final |-> sched_mb_wm_all && bitmap_left == '0 &&
                   loop_mask_dead == (bitmap_and & newest_bits & ((256'd1 << mask_now.in_ch) - 256'd1)));
  a_late_partial :
  assert property (loop_mask_valid && !loop_mask_final |-> !sched_mb_wm_all && bitmap_left == '0 &&
                   loop_mask_dead == (bitmap_and & ((256'd1 << mask_now.in_ch) - 256'd1)));
  c_late_partial :
  cover property (loop_mask_valid && !loop_mask_final);
  // The pass side and the builder stay on a layer that owes a late mask,
  // also in the cycle the builder begins a layer whose request went early
  a_late_leave :
  assert property (pass_advance |-> !builder_owed_now);
  a_late_layer :
  assert property (loop_mb_layer_next |-> !builder_owed);
  a_stream_mask_same :
  assert property (loop_pass_valid && !early_due && !request_first && mask_now.stream && mask_conv |->
                   loop_pass_dead == layer_mask);
  a_bitmap_word :
  assert property (loop_zb_valid && mask_stream |->
                   bitmap_left != '0 && loop_zb_word == bitmap_word && loop_zb_buf == mask_now.in_buf);

  // Planes the builder serves fit one flag window
  a_mask_plane_words :
  assert property (mask_plane |-> mask_now.in_pw <= 10'd64);

  // One builder pulse per accepted layer, in order, for the pass side's
  // layer and never before the last request of the layer before
  a_mask_begin_owed :
  assert property (loop_mb_layer_next |-> mask_owed != 3'd0);
  a_mask_owed :
  assert property (mask_owed <= 3'd2);
  a_mask_begin_pass :
  assert property (loop_mb_layer_next |-> mb_index == pass_index);
  a_mask_begin_after :
  assert property (loop_mb_layer_next |-> mask_taken == layer_passes(mask_layer));

  // Flag and byte-zero reads wait for the producer
  a_zf_plane :
  assert property (loop_zf_word != 10'h3ff |-> mask_plane);
  a_zf_watermark :
  assert property (!zf_early);
  a_zb_vector :
  assert property (loop_zb_valid |-> ((mask_vector || mask_gru) && sched_mb_wm_all) || mask_stream);
  a_zb_hold :
  assert property (loop_zb_valid && !act_zb_ready |=> loop_zb_valid && $stable({loop_zb_buf, loop_zb_word}));

  // GRU requests: R, Z, NH and NX in that order, each at its own block of
  // the dense area, with x elements in R, Z and NX and h elements in R, Z
  // and NH. Before the stream start every h element is dead.
  wire [9:0] gru_index = taken_now;
  wire [6:0] gru_units = mask_now.out_ch[6:0];
  wire [15:0] gru_block = mask_now.out_ch > 9'd32 ? 16'd64 : 16'd32;
  wire [15:0] gru_span = gru_block * 16'(mask_now.in_ch + mask_now.out_ch);
  wire [15:0] gru_nx = gru_block * 16'(2 * (mask_now.in_ch + mask_now.out_ch) + mask_now.out_ch);
  wire [63:0] gru_unit_mask = (64'd1 << gru_units) - 64'd1;
  logic [15:0] gru_offset;
  logic [8:0] gru_in_ch;
  logic [6:0] gru_h_ch;

  always_comb begin
    gru_offset = mask_now.w_offset;
    gru_in_ch = mask_now.in_ch;
    gru_h_ch = gru_units;
    case (gru_index)
      10'd1: gru_offset = mask_now.w_offset + gru_span;
      10'd2: begin
        gru_offset = mask_now.w_offset + 16'(2 * gru_span);
        gru_in_ch = '0;
      end
      10'd3: begin
        gru_offset = mask_now.w_offset + gru_nx;
        gru_h_ch = '0;
      end
      default: ;
    endcase
  end

  a_gru_request :
  assert property (loop_pass_valid && mask_now.kind == KindGru |-> gru_index < 10'd4 &&
                   loop_pass_kind == KindGru && loop_pass_w8 && loop_pass_w_offset == gru_offset &&
                   loop_pass_in_ch == gru_in_ch && loop_pass_h_ch == gru_h_ch && loop_pass_out_ch == mask_now.out_ch);
  a_gru_dead_h :
  assert property (loop_pass_valid |-> (loop_pass_dead_h & ~((64'd1 << loop_pass_h_ch) - 64'd1)) == '0);
  a_gru_dead_h_start :
  assert property (loop_pass_valid && mask_gru && !mask_now.h_live && loop_pass_h_ch != '0 |->
                   loop_pass_dead_h == gru_unit_mask);
  a_dead_h_skip_off :
  assert property (loop_pass_valid && !sched_zero_skip |-> loop_pass_dead_h == '0);
  a_pass_w8 :
  assert property (loop_pass_valid && mask_now.kind != KindGru |->
                   loop_pass_h_ch == '0 && loop_pass_w8 == (mask_now.kind == 4'd5 && mask_now.w8));

  c_gru_request_nx :
  cover property (pass_take && mask_now.kind == KindGru && gru_index == 10'd3);

  c_mask_live :
  cover property (pass_take && mask_plane && loop_pass_dead == '0);
  c_mask_all_dead :
  cover property (pass_take && mask_plane && loop_pass_dead == mask_all);
  c_vector_all_dead :
  cover property (pass_take && mask_vector && loop_pass_dead == mask_all);
  c_builder_watermark :
  cover property (zf_at_watermark);
  c_bitmap_read :
  cover property (loop_zb_valid && act_zb_ready && mask_stream);
  c_stream_mask_dead :
  cover property (pass_take && mask_stream && loop_pass_dead != '0);

endmodule

bind tv_loop tv_loop_sva u_tv_loop_sva (
    .*,
    .layer_done  (layer_done),
    .slot_valid  (slot_valid),
    .pass_slot   (pass_slot),
    .pass_advance(pass_advance)
);
