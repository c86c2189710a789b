// Dead-input mask builder of tv_loop.
// For a full-mode convolution we walk the taps of the next pass, collect the
// input words they read (the word set S), wait until the producer has written
// all of them, and then read the zero flags of S for one input channel per
// cycle. An FC layer reads the byte-zero bits of its input vector instead,
// a GRU those of its input step and then of its state word, and a streaming
// convolution ANDs the ring bitmaps of its live kernel columns. A GRU or a
// streaming convolution builds its masks once for all of its passes. The
// next mask is built while the one before is offered, and a pass request only
// goes out with a finished mask, except the first pass of a streaming
// convolution. That one goes out as soon as the layer begins, marked late,
// so tv_wdec decodes it while the producer drains. Its mask follows on the
// late port, first from the older columns' bitmaps alone, which already
// shows the channels that are live, and then final once the barrier has
// opened.
module tv_loop_mask (
    clk,
    rst_n,
    sched_zero_skip,
    layer_valid,
    layer_cfg,
    layer_passes,
    layer_taken,
    late_hold,
    layer_leave,
    layer_begin,
    pass_take,
    mask_ready,
    mask_dead,
    mask_dead_h,
    mask_late,
    mask_owed,
    late_valid,
    late_final,
    late_dead,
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
    sched_copy_zero
);

  `include "tv_defs.vh"
  `include "tv_loop_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_zero_skip;
  input wire layer_valid;
  input wire [TV_LC_W-1:0] layer_cfg;
  input wire [TV_TILE_W-1:0] layer_passes;
  input wire layer_taken;
  input wire late_hold;
  input wire layer_leave;
  output wire layer_begin;
  input wire pass_take;
  output wire mask_ready;
  output wire [TV_LOOP_DEAD_W-1:0] mask_dead;
  output wire [TV_GRU_H_MAX-1:0] mask_dead_h;
  output wire mask_late;
  output wire mask_owed;
  output wire late_valid;
  output wire late_final;
  output wire [TV_LOOP_DEAD_W-1:0] late_dead;
  input wire [TV_TILE_W-1:0] sched_mb_wm_tiles;
  input wire sched_mb_wm_all;
  output reg loop_zf_buf;
  output reg [TV_ACT_ADDR_W-1:0] loop_zf_word;
  input wire [TV_LANES-1:0] act_zf_flags;
  output reg loop_zb_valid;
  input wire act_zb_ready;
  output reg loop_zb_buf;
  output reg [TV_ACT_ADDR_W-1:0] loop_zb_word;
  input wire act_zb_valid;
  input wire [TV_LANES-1:0] act_zb_zero;
  input wire [TV_CH_MAX-1:0] act_zb_bits;
  input wire [TV_CH_MAX-1:0] post_step_zero;
  input wire sched_copy_zero;

  // Layer fields
  wire [TV_KIND_W-1:0] kind = layer_cfg[TV_LC_KIND+:TV_KIND_W];
  wire [TV_K_W-1:0] kw = layer_cfg[TV_LC_KW+:TV_K_W];
  wire [TV_TAPS_W-1:0] taps = layer_cfg[TV_LC_TAPS+:TV_TAPS_W];
  wire sy2 = layer_cfg[TV_LC_SY2];
  wire sx2 = layer_cfg[TV_LC_SX2];
  wire [TV_PAD_W-1:0] pad_y = layer_cfg[TV_LC_PADY+:TV_PAD_W];
  wire [TV_PAD_W-1:0] pad_x = layer_cfg[TV_LC_PADX+:TV_PAD_W];
  wire [TV_CH_W-1:0] in_ch = layer_cfg[TV_LC_INCH+:TV_CH_W];
  wire in_buf = layer_cfg[TV_LC_INBUF];
  wire [TV_LEVEL_W-1:0] in_ly = layer_cfg[TV_LC_INLY+:TV_LEVEL_W];
  wire [TV_LEVEL_W-1:0] in_lx = layer_cfg[TV_LC_INLX+:TV_LEVEL_W];
  wire [TV_LEVEL_W-1:0] out_lx = layer_cfg[TV_LC_OUTLX+:TV_LEVEL_W];
  wire [TV_PITCH_LOG2_W-1:0] pitch_log2 = layer_cfg[TV_LC_PITCH+:TV_PITCH_LOG2_W];
  wire [TV_SUBWORDS_W-1:0] sub_words = layer_cfg[TV_LC_SUBWORDS+:TV_SUBWORDS_W];
  wire [TV_ACT_ADDR_W-1:0] in_pw = layer_cfg[TV_LC_INPW+:TV_ACT_ADDR_W];
  wire [TV_ACT_ADDR_W-1:0] in_base = layer_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W];
  wire streaming = layer_cfg[TV_LC_STREAM];
  wire [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] tap_base = layer_cfg[TV_LC_TAPBASE+:TV_STREAM_TAPS*TV_ACT_ADDR_W];
  wire [TV_STREAM_TAPS-1:0] tap_live = layer_cfg[TV_LC_TAPLIVE+:TV_STREAM_TAPS];
  wire in_bitmap = layer_cfg[TV_LC_INBITMAP];
  wire [TV_RING_WORDS_W-1:0] step_words = layer_cfg[TV_LC_STEPWORDS+:TV_RING_WORDS_W];
  wire first_layer = layer_cfg[TV_LC_FIRST];
  wire [TV_CH_W-1:0] out_ch = layer_cfg[TV_LC_OUTCH+:TV_CH_W];
  wire [TV_ACT_ADDR_W-1:0] h_base = layer_cfg[TV_LC_HBASE+:TV_ACT_ADDR_W];
  wire h_live = layer_cfg[TV_LC_HLIVE];
  wire unused_cfg = ^{
    layer_cfg[TV_LC_INBITMAP-1:TV_LC_TAPLIVE+TV_STREAM_TAPS],
    layer_cfg[TV_LC_STREAM-1:TV_LC_TAPS+TV_TAPS_W],
    layer_cfg[TV_LC_TAPS-1:TV_LC_INPW+TV_ACT_ADDR_W],
    layer_cfg[TV_LC_PITCH-1:TV_LC_SUBROWS],
    layer_cfg[TV_LC_OUTLX-1:TV_LC_OUTLY],
    layer_cfg[TV_LC_INBUF-1:TV_LC_WOFF],
    layer_cfg[TV_LC_W8],
    layer_cfg[TV_LC_W-1:TV_LC_GRUSPAN]
  };

  wire conv = (kind == TV_KIND_CONV) || (kind == TV_KIND_DWCONV) || (kind == TV_KIND_PWCONV);
  wire vector = kind == TV_KIND_FC;
  wire gru = kind == TV_KIND_GRU;
  wire stream_bitmap = conv && streaming && in_bitmap;
  wire needed = sched_zero_skip && ((conv && !streaming) || vector || stream_bitmap || gru);
  wire [TV_CH_W-1:0] in_ch_last = in_ch - 1'b1;
  wire [TV_LOOP_GROUP_W-1:0] group_last = in_ch_last[TV_CH_IDX_W-1:TV_OFFSET_W];
  wire unused_in_ch_last = ^{in_ch_last[TV_CH_W-1:TV_CH_IDX_W], in_ch_last[TV_OFFSET_W-1:0]};

  // Channels that exist in the layer, and hidden units of a GRU
  reg [TV_LOOP_DEAD_W-1:0] chan_below;
  reg [TV_GRU_H_MAX-1:0] unit_below;
  integer i;

  always @(*) begin
    for (i = 0; i < TV_LOOP_DEAD_W; i = i + 1) begin
      chan_below[i] = i[TV_CH_W-1:0] < in_ch;
    end
    for (i = 0; i < TV_GRU_H_MAX; i = i + 1) begin
      unit_below[i] = i[TV_CH_W-1:0] < out_ch;
    end
  end

  // Layer progress. The pass side of tv_loop leaves a layer only after its
  // last request was taken, so every layer begins exactly once.
  reg begun;
  reg [TV_LOOP_BUILD_W-1:0] state;
  reg [TV_TILE_W-1:0] built;
  reg [TV_LOOP_DEAD_W-1:0] build_mask;
  reg [TV_GRU_H_MAX-1:0] build_mask_h;
  reg offer_ready;
  reg offer_late;
  reg [TV_LOOP_DEAD_W-1:0] offer_mask;
  reg [TV_GRU_H_MAX-1:0] offer_mask_h;

  // Late mask state of a streaming layer's first pass
  reg early;
  reg late_owed;
  reg late_sent;
  reg final_ready;
  reg older_any;
  reg partial_sent;

  assign layer_begin = layer_valid && !begun;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begun <= 1'b0;
    end else if (layer_leave) begin
      begun <= 1'b0;
    end else if (layer_begin) begin
      begun <= 1'b1;
    end
  end

  wire late_send;
  wire hand_off = (state == TV_LOOP_BUILD_DONE) && (early ? (late_send || late_sent) : (!offer_ready || pass_take));
  wire more_passes = built + 1'b1 != layer_passes;
  wire pass_start = (layer_begin && needed && (layer_passes != {TV_TILE_W{1'b0}})) || (hand_off && more_passes);
  wire early_begin = layer_begin && needed && stream_bitmap && (layer_passes != {TV_TILE_W{1'b0}});
  wire early_offer = early_begin && !layer_taken;

  assign mask_ready  = !needed || offer_ready;
  assign mask_dead   = needed ? offer_mask : {TV_LOOP_DEAD_W{1'b0}};
  assign mask_dead_h = needed ? offer_mask_h : {TV_GRU_H_MAX{1'b0}};
  assign mask_late   = needed && offer_late;
  assign mask_owed   = early && !late_sent;

  // Output tile of the pass being built
  reg [TV_SUBWORDS_W-1:0] tile_j;
  reg [2:0] tile_py;
  reg [2:0] tile_px;
  wire tile_j_end = tile_j == sub_words - 1'b1;
  wire tile_px_end = {1'b0, tile_px} == ((4'd1 << out_lx) - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      built   <= {TV_TILE_W{1'b0}};
      tile_j  <= {TV_SUBWORDS_W{1'b0}};
      tile_py <= 3'd0;
      tile_px <= 3'd0;
    end else if (layer_begin) begin
      built   <= {TV_TILE_W{1'b0}};
      tile_j  <= {TV_SUBWORDS_W{1'b0}};
      tile_py <= 3'd0;
      tile_px <= 3'd0;
    end else if (hand_off) begin
      built <= built + 1'b1;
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

  // Tap walk, one tap per cycle
  reg [TV_TAPS_W-1:0] tap;
  reg [TV_K_W-1:0] tap_ky;
  reg [TV_K_W-1:0] tap_kx;
  wire tap_step = state == TV_LOOP_BUILD_TAPS;
  wire tap_last = tap == taps - 1'b1;
  wire tap_kx_end = tap_kx == kw - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap    <= {TV_TAPS_W{1'b0}};
      tap_ky <= {TV_K_W{1'b0}};
      tap_kx <= {TV_K_W{1'b0}};
    end else if (pass_start) begin
      tap    <= {TV_TAPS_W{1'b0}};
      tap_ky <= {TV_K_W{1'b0}};
      tap_kx <= {TV_K_W{1'b0}};
    end else if (tap_step) begin
      tap    <= tap + 1'b1;
      tap_ky <= tap_kx_end ? tap_ky + 1'b1 : tap_ky;
      tap_kx <= tap_kx_end ? {TV_K_W{1'b0}} : tap_kx + 1'b1;
    end
  end

  // Input phase and shift of the tap, then its sub-plane and run start
  wire [TV_LOOP_Q_W-1:0] tap_py = {{(TV_LOOP_Q_W - 3) {1'b0}}, tile_py};
  wire [TV_LOOP_Q_W-1:0] tap_px = {{(TV_LOOP_Q_W - 3) {1'b0}}, tile_px};
  wire signed [TV_LOOP_Q_W-1:0] tap_qy = (sy2 ? (tap_py << 1) : tap_py) +
      {{(TV_LOOP_Q_W - TV_K_W) {1'b0}}, tap_ky} - {{(TV_LOOP_Q_W - TV_PAD_W) {1'b0}}, pad_y};
  wire signed [TV_LOOP_Q_W-1:0] tap_qx = (sx2 ? (tap_px << 1) : tap_px) +
      {{(TV_LOOP_Q_W - TV_K_W) {1'b0}}, tap_kx} - {{(TV_LOOP_Q_W - TV_PAD_W) {1'b0}}, pad_x};
  wire [2:0] tap_phase_y = tap_qy[2:0] & ~(3'b111 << in_ly);
  wire [2:0] tap_phase_x = tap_qx[2:0] & ~(3'b111 << in_lx);
  wire signed [TV_LOOP_Q_W-1:0] tap_shift_y = tap_qy >>> in_ly;
  wire signed [TV_LOOP_Q_W-1:0] tap_shift_x = tap_qx >>> in_lx;
  wire [5:0] tap_sub_plane = ({3'b000, tap_phase_y} << in_lx) | {3'b000, tap_phase_x};
  wire signed [TV_LOOP_BYTE_W-1:0] tap_run = ($signed(
      {{(TV_LOOP_BYTE_W - TV_LOOP_Q_W) {tap_shift_y[TV_LOOP_Q_W-1]}}, tap_shift_y}
  ) <<< pitch_log2) + $signed(
      {{(TV_LOOP_BYTE_W - TV_LOOP_Q_W) {tap_shift_x[TV_LOOP_Q_W-1]}}, tap_shift_x}
  );

  // Stage 1: sub-plane and run start
  reg t1_valid;
  reg [5:0] t1_sub_plane;
  reg signed [TV_LOOP_BYTE_W-1:0] t1_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else begin
      t1_valid <= tap_step;
    end
  end

  always @(posedge clk) begin
    t1_sub_plane <= tap_sub_plane;
    t1_run <= tap_run;
  end

  // Stage 2: first word of the run, and whether it spills into the next
  reg t2_valid;
  reg signed [TV_LOOP_WORD_W-1:0] t2_word;
  reg t2_spill;
  wire [11:0] t1_sub_base = t1_sub_plane * sub_words;
  wire signed [TV_LOOP_WORD_W-1:0] t1_word = $signed(
      {1'b0, t1_sub_base}
  ) + $signed(
      {{(TV_LOOP_WORD_W - TV_SUBWORDS_W) {1'b0}}, tile_j}
  ) + (t1_run >>> TV_OFFSET_W);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid;
    end
  end

  always @(posedge clk) begin
    t2_word  <= t1_word;
    t2_spill <= t1_run[TV_OFFSET_W-1:0] != {TV_OFFSET_W{1'b0}};
  end

  // Stage 3: the words that lie in the channel's plane. We keep the lower
  // one and whether the next one joins it, so a run starting at word -1 is
  // just word 0. The layer rules keep a plane within 64 words, so a word of
  // S fits in six bits and S in one flag window.
  reg t3_valid;
  reg t3_any;
  reg t3_pair;
  reg [TV_OFFSET_W-1:0] t3_low;
  reg [TV_OFFSET_W-1:0] t3_high;
  wire signed [TV_LOOP_WORD_W-1:0] t2_next = t2_word + 1'b1;
  wire signed [TV_LOOP_WORD_W-1:0] plane_words = $signed({3'b000, in_pw});
  wire t2_first_in = !t2_word[TV_LOOP_WORD_W-1] && (t2_word < plane_words);
  wire t2_next_in = t2_spill && !t2_next[TV_LOOP_WORD_W-1] && (t2_next < plane_words);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t3_valid <= 1'b0;
      t3_any   <= 1'b0;
    end else begin
      t3_valid <= t2_valid;
      t3_any   <= t2_valid && (t2_first_in || t2_next_in);
    end
  end

  always @(posedge clk) begin
    t3_pair <= t2_first_in && t2_next_in;
    t3_low  <= t2_first_in ? t2_word[TV_OFFSET_W-1:0] : t2_next[TV_OFFSET_W-1:0];
    t3_high <= t2_next_in ? t2_next[TV_OFFSET_W-1:0] : t2_word[TV_OFFSET_W-1:0];
  end

  // Word set of the pass and its highest word
  reg [TV_LANES-1:0] set_words;
  reg set_any;
  reg [TV_OFFSET_W-1:0] set_max;
  wire [TV_LANES-1:0] t3_first = {{(TV_LANES - 1) {1'b0}}, 1'b1} << t3_low;
  wire [TV_LANES-1:0] t3_words = t3_pair ? (t3_first | (t3_first << 1)) : t3_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_any <= 1'b0;
      set_max <= {TV_OFFSET_W{1'b0}};
    end else if (pass_start) begin
      set_any <= 1'b0;
      set_max <= {TV_OFFSET_W{1'b0}};
    end else if (t3_any) begin
      set_any <= 1'b1;
      if (t3_high > set_max) begin
        set_max <= t3_high;
      end
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      set_words <= {TV_LANES{1'b0}};
    end else if (t3_any) begin
      set_words <= set_words | t3_words;
    end
  end

  // Flag window reads, one per channel, once every word of S is written
  wire set_done = (state == TV_LOOP_BUILD_READ) && !t1_valid && !t2_valid && !t3_valid;
  wire written = sched_mb_wm_all ||
      ({{(TV_TILE_W - TV_OFFSET_W) {1'b0}}, set_max} < sched_mb_wm_tiles);
  wire issue = set_done && set_any && written;
  wire empty_pass = set_done && !set_any;

  reg [TV_CH_IDX_W-1:0] read_chan;
  reg [TV_ACT_ADDR_W-1:0] read_word;
  wire read_last = {1'b0, read_chan} == in_ch_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_chan <= {TV_CH_IDX_W{1'b0}};
      read_word <= {TV_ACT_ADDR_W{1'b0}};
    end else if (pass_start) begin
      read_chan <= {TV_CH_IDX_W{1'b0}};
      read_word <= in_base;
    end else if (issue) begin
      read_chan <= read_chan + 1'b1;
      read_word <= read_word + in_pw;
    end
  end

  // Between reads the window rests at the last word address, where it
  // covers no word of the buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_zf_buf  <= 1'b0;
      loop_zf_word <= {TV_ACT_ADDR_W{1'b1}};
    end else if (issue) begin
      loop_zf_buf  <= in_buf;
      loop_zf_word <= read_word;
    end else begin
      loop_zf_word <= {TV_ACT_ADDR_W{1'b1}};
    end
  end

  // Read stages: the window is on the port, then its flags are back. S
  // holds until the next pass starts, which is after the last flags are
  // back, so we compare against set_words itself.
  reg r1_valid;
  reg r1_last;
  reg [TV_CH_IDX_W-1:0] r1_chan;
  reg r2_valid;
  reg r2_last;
  reg [TV_CH_IDX_W-1:0] r2_chan;
  wire chan_live = |(set_words & ~act_zf_flags);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else begin
      r1_valid <= issue;
      r2_valid <= r1_valid;
    end
  end

  always @(posedge clk) begin
    r1_last <= read_last;
    r1_chan <= read_chan;
    r2_last <= r1_last;
    r2_chan <= r1_chan;
  end

  // Byte-zero reads of the FC or GRU input vector, once its producer is
  // done. A GRU then reads its state word, unless that slot lies before the
  // stream start.
  reg vector_asked;
  reg [TV_LOOP_GROUP_W:0] vector_group;
  reg [TV_LOOP_GROUP_W:0] vector_taken;
  reg [TV_LOOP_GROUP_W:0] vector_answers;
  wire [TV_LOOP_GROUP_W:0] x_last = {1'b0, group_last};
  wire [TV_LOOP_GROUP_W:0] vector_last = x_last + {{TV_LOOP_GROUP_W{1'b0}}, gru && h_live};
  wire vector_start = (state == TV_LOOP_BUILD_VECTOR) && !vector_asked && sched_mb_wm_all;
  wire zb_take = loop_zb_valid && act_zb_ready;
  wire vector_answer = (state == TV_LOOP_BUILD_VECTOR) && act_zb_valid && (vector_answers != vector_taken);
  wire vector_done = vector_answer && (vector_answers == vector_last);
  wire h_answer = vector_done && gru && h_live;

  // Bitmap reads of the older live columns of a streaming layer, lowest
  // column first. Those slots were written in earlier hops, so the reads
  // need no barrier.
  reg [TV_STREAM_TAPS-1:0] bitmap_left;
  reg [TV_LOOP_BITMAP_N_W-1:0] bitmap_taken;
  reg [TV_LOOP_BITMAP_N_W-1:0] bitmap_answers;
  reg [TV_K_W-1:0] bitmap_kx;
  integer k;

  always @(*) begin
    bitmap_kx = {TV_K_W{1'b0}};
    for (k = TV_STREAM_TAPS - 1; k >= 0; k = k - 1) begin
      if (bitmap_left[k]) begin
        bitmap_kx = k[TV_K_W-1:0];
      end
    end
  end

  wire [TV_STREAM_TAPS-1:0] older_columns = ({{(TV_STREAM_TAPS - 1) {1'b0}}, 1'b1} << (kw - 1'b1)) - 1'b1;
  wire [TV_STREAM_TAPS-1:0] newest_column = tap_live >> (kw - 1'b1);
  wire unused_newest_column = ^newest_column[TV_STREAM_TAPS-1:1];
  wire [TV_ACT_ADDR_W-1:0] bitmap_word = tap_base[bitmap_kx*TV_ACT_ADDR_W+:TV_ACT_ADDR_W] +
      {{(TV_ACT_ADDR_W - TV_RING_WORDS_W) {1'b0}}, step_words};
  wire bitmap_state = state == TV_LOOP_BUILD_BITMAP;
  wire bitmap_issue = bitmap_state && (bitmap_left != {TV_STREAM_TAPS{1'b0}}) && (!loop_zb_valid || zb_take);
  wire bitmap_answer = bitmap_state && act_zb_valid && (bitmap_answers != bitmap_taken);
  wire bitmap_finish = bitmap_state && (bitmap_left == {TV_STREAM_TAPS{1'b0}}) && !loop_zb_valid &&
      (bitmap_answers == bitmap_taken) && sched_mb_wm_all;

  // Newest step's bits straight from their writer, only once the barrier
  // has opened
  wire [TV_CH_MAX-1:0] newest_bits = !newest_column[0] ? {TV_CH_MAX{1'b1}} :
      first_layer ? {{(TV_CH_MAX - 1) {1'b0}}, sched_copy_zero} : post_step_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_left    <= {TV_STREAM_TAPS{1'b0}};
      bitmap_taken   <= {TV_LOOP_BITMAP_N_W{1'b0}};
      bitmap_answers <= {TV_LOOP_BITMAP_N_W{1'b0}};
    end else if (pass_start) begin
      bitmap_left    <= (layer_begin && stream_bitmap) ? (tap_live & older_columns) : {TV_STREAM_TAPS{1'b0}};
      bitmap_taken <= {TV_LOOP_BITMAP_N_W{1'b0}};
      bitmap_answers <= {TV_LOOP_BITMAP_N_W{1'b0}};
    end else begin
      if (bitmap_issue) begin
        bitmap_left[bitmap_kx] <= 1'b0;
      end
      if (bitmap_state && zb_take) begin
        bitmap_taken <= bitmap_taken + 1'b1;
      end
      if (bitmap_answer) begin
        bitmap_answers <= bitmap_answers + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_asked   <= 1'b0;
      vector_group   <= {(TV_LOOP_GROUP_W + 1) {1'b0}};
      vector_taken   <= {(TV_LOOP_GROUP_W + 1) {1'b0}};
      vector_answers <= {(TV_LOOP_GROUP_W + 1) {1'b0}};
      loop_zb_valid  <= 1'b0;
      loop_zb_buf    <= 1'b0;
      loop_zb_word   <= {TV_ACT_ADDR_W{1'b0}};
    end else if (pass_start) begin
      vector_asked   <= 1'b0;
      vector_taken   <= {(TV_LOOP_GROUP_W + 1) {1'b0}};
      vector_answers <= {(TV_LOOP_GROUP_W + 1) {1'b0}};
    end else begin
      if (vector_start) begin
        vector_asked  <= 1'b1;
        vector_group  <= {(TV_LOOP_GROUP_W + 1) {1'b0}};
        loop_zb_valid <= 1'b1;
        loop_zb_buf   <= in_buf;
        loop_zb_word  <= in_base;
      end else if (bitmap_issue) begin
        loop_zb_valid <= 1'b1;
        loop_zb_buf   <= in_buf;
        loop_zb_word  <= bitmap_word;
      end else if (zb_take && bitmap_state) begin
        loop_zb_valid <= 1'b0;
      end else if (zb_take) begin
        vector_group  <= vector_group + 1'b1;
        loop_zb_valid <= vector_group != vector_last;
        loop_zb_word  <= (vector_group == x_last) ? h_base : loop_zb_word + 1'b1;
      end
      if (zb_take && !bitmap_state) begin
        vector_taken <= vector_taken + 1'b1;
      end
      if (vector_answer) begin
        vector_answers <= vector_answers + 1'b1;
      end
    end
  end

  // Late masks. The AND of the older columns goes out once, while the
  // barrier is still shut, and the final mask at the barrier, with the
  // newest bits taken straight from their writer.
  wire reads_back = bitmap_state && (bitmap_left == {TV_STREAM_TAPS{1'b0}}) && !loop_zb_valid &&
      (bitmap_answers == bitmap_taken);
  wire partial_send = late_owed && older_any && !partial_sent && reads_back && !sched_mb_wm_all;

  assign late_send  = late_owed && (bitmap_finish || final_ready) && !late_hold;
  assign late_valid = late_send || partial_send;
  assign late_final = late_send;
  assign late_dead  = (final_ready || !late_send) ? build_mask : (build_mask & newest_bits);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early        <= 1'b0;
      late_owed    <= 1'b0;
      late_sent    <= 1'b0;
      final_ready  <= 1'b0;
      older_any    <= 1'b0;
      partial_sent <= 1'b0;
    end else begin
      if (early_begin) begin
        older_any    <= (tap_live & older_columns) != {TV_STREAM_TAPS{1'b0}};
        partial_sent <= 1'b0;
      end else if (partial_send) begin
        partial_sent <= 1'b1;
      end
      if (early_begin) begin
        early <= 1'b1;
      end else if (hand_off) begin
        early <= 1'b0;
      end
      if ((pass_take && offer_late) || (early_begin && layer_taken)) begin
        late_owed <= 1'b1;
      end else if (late_send) begin
        late_owed <= 1'b0;
      end
      if (hand_off) begin
        late_sent <= 1'b0;
      end else if (late_send) begin
        late_sent <= 1'b1;
      end
      if (early && bitmap_finish) begin
        final_ready <= 1'b1;
      end else if (hand_off) begin
        final_ready <= 1'b0;
      end
    end
  end

  // Mask of the pass being built
  integer g;

  // A streaming convolution or a GRU keeps its mask for every pass after
  // the first
  always @(posedge clk) begin
    if (pass_start && (stream_bitmap || gru)) begin
      if (layer_begin) begin
        build_mask <= stream_bitmap ? chan_below : {TV_LOOP_DEAD_W{1'b0}};
      end
    end else if (pass_start) begin
      build_mask <= {TV_LOOP_DEAD_W{1'b0}};
    end else if (bitmap_answer) begin
      build_mask <= build_mask & act_zb_bits;
    end else if (bitmap_finish) begin
      build_mask <= build_mask & newest_bits;
    end else if (empty_pass) begin
      build_mask <= chan_below;
    end else if (r2_valid) begin
      build_mask[r2_chan] <= !chan_live;
    end else if (vector_answer) begin
      for (g = 0; g < TV_LOOP_DEAD_W / TV_LANES; g = g + 1) begin
        if (vector_answers == g[TV_LOOP_GROUP_W:0]) begin
          build_mask[g*TV_LANES+:TV_LANES] <= act_zb_zero & chan_below[g*TV_LANES+:TV_LANES];
        end
      end
    end
  end

  // Dead h elements. Before the stream start the state reads as zero, so
  // every unit is dead.
  always @(posedge clk) begin
    if (pass_start && layer_begin) begin
      build_mask_h <= h_live ? {TV_GRU_H_MAX{1'b0}} : unit_below;
    end else if (h_answer) begin
      build_mask_h <= act_zb_zero & unit_below;
    end
  end

  // Builder states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TV_LOOP_BUILD_IDLE;
    end else if (pass_start) begin
      if (vector) begin
        state <= TV_LOOP_BUILD_VECTOR;
      end else if (gru) begin
        state <= layer_begin ? TV_LOOP_BUILD_VECTOR : TV_LOOP_BUILD_DONE;
      end else if (stream_bitmap) begin
        state <= layer_begin ? TV_LOOP_BUILD_BITMAP : TV_LOOP_BUILD_DONE;
      end else begin
        state <= TV_LOOP_BUILD_TAPS;
      end
    end else begin
      case (state)
        TV_LOOP_BUILD_TAPS: begin
          if (tap_last) begin
            state <= TV_LOOP_BUILD_READ;
          end
        end
        TV_LOOP_BUILD_READ: begin
          if (empty_pass) begin
            state <= TV_LOOP_BUILD_DONE;
          end else if (issue && read_last) begin
            state <= TV_LOOP_BUILD_FLUSH;
          end
        end
        TV_LOOP_BUILD_FLUSH: begin
          if (r2_valid && r2_last) begin
            state <= TV_LOOP_BUILD_DONE;
          end
        end
        TV_LOOP_BUILD_VECTOR: begin
          if (vector_done) begin
            state <= TV_LOOP_BUILD_DONE;
          end
        end
        TV_LOOP_BUILD_BITMAP: begin
          if (bitmap_finish) begin
            state <= TV_LOOP_BUILD_DONE;
          end
        end
        TV_LOOP_BUILD_DONE: begin
          if (hand_off) begin
            state <= TV_LOOP_BUILD_IDLE;
          end
        end
        default: state <= TV_LOOP_BUILD_IDLE;
      endcase
    end
  end

  // Offered mask, held until its request is taken. An early request offers
  // every channel as possibly dead.
  wire offer = (hand_off && !early) || early_offer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_ready <= 1'b0;
      offer_late  <= 1'b0;
    end else if (offer) begin
      offer_ready <= 1'b1;
      offer_late  <= early_offer;
    end else if (pass_take) begin
      offer_ready <= 1'b0;
      offer_late  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (offer) begin
      offer_mask   <= early_offer ? chan_below : build_mask;
      offer_mask_h <= build_mask_h;
    end
  end

endmodule
