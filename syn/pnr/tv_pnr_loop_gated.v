// Layout harness for the balance of the free and the gated clock trees.
// tv_loop runs on the gated clock as in tv_top, and its configuration and
// read-window inputs come from flops on the free clock, as they do from
// tv_sched. Its answers to tv_sched are taken by flops on the free clock.
// The other ports meet gated units in tv_top and stay ports here.
module tv_pnr_loop_gated (
    clk,
    rst_n,
    eng_clk_en,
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
    sched_copy_zero,
    post_step_zero,
    act_zb_bits,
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
  input wire eng_clk_en;
  input wire sched_lcfg_valid;
  output reg loop_lcfg_ready;
  output reg loop_layer_next;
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
  input wire sched_copy_zero;
  input wire [TV_CH_MAX-1:0] post_step_zero;
  input wire [TV_CH_MAX-1:0] act_zb_bits;
  input wire [TV_TILE_W-1:0] sched_rd_wm_tiles;
  input wire sched_rd_wm_all;
  input wire sched_zero_skip;
  output reg loop_mb_layer_next;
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
  output reg loop_stream_done;
  output reg loop_stream_err;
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
  input wire [TV_LANES*TV_DIGIT_SHIFT_W-1:0] wdec_term_lane_shift;
  input wire col_stall;
  output wire loop_rd_valid;
  input wire act_rd_ready;
  output wire loop_rd_buf;
  output wire [TV_ACT_ADDR_W-1:0] loop_rd_word;
  output wire [TV_OFFSET_W-1:0] loop_rd_offset;
  output wire [TV_LANES-1:0] loop_rd_mask;
  output wire loop_rd_bcast;
  output wire [TV_TAG_W-1:0] loop_rd_tag;

  // Engine clock
  reg  eng_clk_en_q;
  wire eclk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_clk_en_q <= 1'b0;
    end else begin
      eng_clk_en_q <= eng_clk_en;
    end
  end

  tv_clock_gate u_eng_gate (
      .clk    (clk),
      .enable (eng_clk_en_q),
      .test_en(1'b0),
      .gclk   (eclk)
  );

  // Scheduler side on the free clock
  reg                                     lcfg_valid_q;
  reg  [                   TV_KIND_W-1:0] lcfg_kind_q;
  reg  [                      TV_K_W-1:0] lcfg_kh_q;
  reg  [                      TV_K_W-1:0] lcfg_kw_q;
  reg                                     lcfg_sy2_q;
  reg                                     lcfg_sx2_q;
  reg  [                    TV_PAD_W-1:0] lcfg_pad_y_q;
  reg  [                    TV_PAD_W-1:0] lcfg_pad_x_q;
  reg  [                     TV_CH_W-1:0] lcfg_in_ch_q;
  reg  [                     TV_CH_W-1:0] lcfg_out_ch_q;
  reg  [                  TV_BYTES_W-1:0] lcfg_w_offset_q;
  reg  [                  TV_BYTES_W-1:0] lcfg_w_bytes_q;
  reg                                     lcfg_in_buf_q;
  reg  [                  TV_LEVEL_W-1:0] lcfg_in_ly_q;
  reg  [                  TV_LEVEL_W-1:0] lcfg_in_lx_q;
  reg  [                  TV_LEVEL_W-1:0] lcfg_out_ly_q;
  reg  [                  TV_LEVEL_W-1:0] lcfg_out_lx_q;
  reg  [                TV_SUBROWS_W-1:0] lcfg_sub_rows_q;
  reg  [             TV_PITCH_LOG2_W-1:0] lcfg_pitch_log2_q;
  reg  [               TV_SUBWORDS_W-1:0] lcfg_sub_words_q;
  reg  [               TV_ACT_ADDR_W-1:0] lcfg_in_plane_words_q;
  reg  [               TV_ACT_ADDR_W-1:0] lcfg_out_plane_words_q;
  reg                                     lcfg_in_vector_q;
  reg                                     lcfg_in_bitmap_q;
  reg  [             TV_RING_WORDS_W-1:0] lcfg_step_words_q;
  reg                                     lcfg_first_q;
  reg                                     copy_zero_q;
  reg                                     lcfg_stream_q;
  reg  [               TV_ACT_ADDR_W-1:0] lcfg_in_base_q;
  reg  [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] lcfg_tap_base_q;
  reg  [              TV_STREAM_TAPS-1:0] lcfg_tap_live_q;
  reg  [              TV_RING_SLOT_W-1:0] lcfg_ring_slot_q;
  reg  [             TV_RING_DEPTH_W-1:0] lcfg_ring_depth_q;
  reg  [             TV_RING_WORDS_W-1:0] lcfg_ring_words_q;
  reg  [             TV_RING_DEPTH_W-1:0] lcfg_ring_steps_q;
  reg  [               TV_ACT_ADDR_W-1:0] lcfg_ring_top_q;
  reg  [                TV_TPOOL_N_W-1:0] lcfg_tpool_n_q;
  reg                                     zero_skip_q;
  reg  [                   TV_TILE_W-1:0] mb_wm_tiles_q;
  reg                                     mb_wm_all_q;
  reg  [                   TV_TILE_W-1:0] rd_wm_tiles_q;
  reg                                     rd_wm_all_q;
  wire                                    lcfg_ready;
  wire                                    layer_next;
  wire                                    stream_done;
  wire                                    stream_err;
  wire                                    mb_layer_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcfg_valid_q    <= 1'b0;
      loop_lcfg_ready <= 1'b0;
      loop_layer_next <= 1'b0;
      loop_stream_done <= 1'b0;
      loop_stream_err <= 1'b0;
      loop_mb_layer_next <= 1'b0;
    end else begin
      lcfg_valid_q    <= sched_lcfg_valid;
      loop_lcfg_ready <= lcfg_ready;
      loop_layer_next <= layer_next;
      loop_stream_done <= stream_done;
      loop_stream_err <= stream_err;
      loop_mb_layer_next <= mb_layer_next;
    end
  end

  always @(posedge clk) begin
    lcfg_kind_q            <= sched_lcfg_kind;
    lcfg_kh_q              <= sched_lcfg_kh;
    lcfg_kw_q              <= sched_lcfg_kw;
    lcfg_sy2_q             <= sched_lcfg_sy2;
    lcfg_sx2_q             <= sched_lcfg_sx2;
    lcfg_pad_y_q           <= sched_lcfg_pad_y;
    lcfg_pad_x_q           <= sched_lcfg_pad_x;
    lcfg_in_ch_q           <= sched_lcfg_in_ch;
    lcfg_out_ch_q          <= sched_lcfg_out_ch;
    lcfg_w_offset_q        <= sched_lcfg_w_offset;
    lcfg_w_bytes_q         <= sched_lcfg_w_bytes;
    lcfg_in_buf_q          <= sched_lcfg_in_buf;
    lcfg_in_ly_q           <= sched_lcfg_in_ly;
    lcfg_in_lx_q           <= sched_lcfg_in_lx;
    lcfg_out_ly_q          <= sched_lcfg_out_ly;
    lcfg_out_lx_q          <= sched_lcfg_out_lx;
    lcfg_sub_rows_q        <= sched_lcfg_sub_rows;
    lcfg_pitch_log2_q      <= sched_lcfg_pitch_log2;
    lcfg_sub_words_q       <= sched_lcfg_sub_words;
    lcfg_in_plane_words_q  <= sched_lcfg_in_plane_words;
    lcfg_out_plane_words_q <= sched_lcfg_out_plane_words;
    lcfg_in_vector_q       <= sched_lcfg_in_vector;
    lcfg_in_bitmap_q       <= sched_lcfg_in_bitmap;
    lcfg_step_words_q      <= sched_lcfg_step_words;
    lcfg_first_q           <= sched_lcfg_first;
    copy_zero_q            <= sched_copy_zero;
    lcfg_stream_q          <= sched_lcfg_stream;
    lcfg_in_base_q         <= sched_lcfg_in_base;
    lcfg_tap_base_q        <= sched_lcfg_tap_base;
    lcfg_tap_live_q        <= sched_lcfg_tap_live;
    lcfg_ring_slot_q       <= sched_lcfg_ring_slot;
    lcfg_ring_depth_q      <= sched_lcfg_ring_depth;
    lcfg_ring_words_q      <= sched_lcfg_ring_words;
    lcfg_ring_steps_q      <= sched_lcfg_ring_steps;
    lcfg_ring_top_q        <= sched_lcfg_ring_top;
    lcfg_tpool_n_q         <= sched_lcfg_tpool_n;
    zero_skip_q            <= sched_zero_skip;
    mb_wm_tiles_q          <= sched_mb_wm_tiles;
    mb_wm_all_q            <= sched_mb_wm_all;
    rd_wm_tiles_q          <= sched_rd_wm_tiles;
    rd_wm_all_q            <= sched_rd_wm_all;
  end

  // Loop on the engine clock
  tv_loop u_loop (
      .clk                       (eclk),
      .rst_n                     (rst_n),
      .sched_lcfg_valid          (lcfg_valid_q),
      .loop_lcfg_ready           (lcfg_ready),
      .loop_layer_next           (layer_next),
      .sched_lcfg_kind           (lcfg_kind_q),
      .sched_lcfg_kh             (lcfg_kh_q),
      .sched_lcfg_kw             (lcfg_kw_q),
      .sched_lcfg_sy2            (lcfg_sy2_q),
      .sched_lcfg_sx2            (lcfg_sx2_q),
      .sched_lcfg_pad_y          (lcfg_pad_y_q),
      .sched_lcfg_pad_x          (lcfg_pad_x_q),
      .sched_lcfg_in_ch          (lcfg_in_ch_q),
      .sched_lcfg_out_ch         (lcfg_out_ch_q),
      .sched_lcfg_w_offset       (lcfg_w_offset_q),
      .sched_lcfg_w_bytes        (lcfg_w_bytes_q),
      .sched_lcfg_in_buf         (lcfg_in_buf_q),
      .sched_lcfg_in_ly          (lcfg_in_ly_q),
      .sched_lcfg_in_lx          (lcfg_in_lx_q),
      .sched_lcfg_out_ly         (lcfg_out_ly_q),
      .sched_lcfg_out_lx         (lcfg_out_lx_q),
      .sched_lcfg_sub_rows       (lcfg_sub_rows_q),
      .sched_lcfg_pitch_log2     (lcfg_pitch_log2_q),
      .sched_lcfg_sub_words      (lcfg_sub_words_q),
      .sched_lcfg_in_plane_words (lcfg_in_plane_words_q),
      .sched_lcfg_out_plane_words(lcfg_out_plane_words_q),
      .sched_lcfg_in_vector      (lcfg_in_vector_q),
      .sched_lcfg_stream         (lcfg_stream_q),
      .sched_lcfg_in_base        (lcfg_in_base_q),
      .sched_lcfg_tap_base       (lcfg_tap_base_q),
      .sched_lcfg_tap_live       (lcfg_tap_live_q),
      .sched_lcfg_ring_slot      (lcfg_ring_slot_q),
      .sched_lcfg_ring_depth     (lcfg_ring_depth_q),
      .sched_lcfg_ring_words     (lcfg_ring_words_q),
      .sched_lcfg_ring_steps     (lcfg_ring_steps_q),
      .sched_lcfg_ring_top       (lcfg_ring_top_q),
      .sched_lcfg_tpool_n        (lcfg_tpool_n_q),
      .sched_lcfg_in_bitmap      (lcfg_in_bitmap_q),
      .sched_lcfg_step_words     (lcfg_step_words_q),
      .sched_lcfg_first          (lcfg_first_q),
      .sched_copy_zero           (copy_zero_q),
      .post_step_zero            (post_step_zero),
      .act_zb_bits               (act_zb_bits),
      .sched_rd_wm_tiles         (rd_wm_tiles_q),
      .sched_rd_wm_all           (rd_wm_all_q),
      .sched_zero_skip           (zero_skip_q),
      .loop_mb_layer_next        (mb_layer_next),
      .sched_mb_wm_tiles         (mb_wm_tiles_q),
      .sched_mb_wm_all           (mb_wm_all_q),
      .loop_zf_buf               (loop_zf_buf),
      .loop_zf_word              (loop_zf_word),
      .act_zf_flags              (act_zf_flags),
      .loop_zb_valid             (loop_zb_valid),
      .act_zb_ready              (act_zb_ready),
      .loop_zb_buf               (loop_zb_buf),
      .loop_zb_word              (loop_zb_word),
      .act_zb_valid              (act_zb_valid),
      .act_zb_zero               (act_zb_zero),
      .loop_stream_done          (stream_done),
      .loop_stream_err           (stream_err),
      .loop_pass_valid           (loop_pass_valid),
      .wdec_pass_ready           (wdec_pass_ready),
      .loop_pass_kind            (loop_pass_kind),
      .loop_pass_w_offset        (loop_pass_w_offset),
      .loop_pass_w_bytes         (loop_pass_w_bytes),
      .loop_pass_taps            (loop_pass_taps),
      .loop_pass_in_ch           (loop_pass_in_ch),
      .loop_pass_out_ch          (loop_pass_out_ch),
      .loop_pass_dead            (loop_pass_dead),
      .loop_pass_first           (loop_pass_first),
      .wdec_term_valid           (wdec_term_valid),
      .loop_term_ready           (loop_term_ready),
      .wdec_term_eop             (wdec_term_eop),
      .wdec_check_valid          (wdec_check_valid),
      .wdec_check_err            (wdec_check_err),
      .wdec_term_neg             (wdec_term_neg),
      .wdec_term_shift           (wdec_term_shift),
      .wdec_term_first           (wdec_term_first),
      .wdec_term_last            (wdec_term_last),
      .wdec_term_oc              (wdec_term_oc),
      .wdec_term_ic              (wdec_term_ic),
      .wdec_term_tap             (wdec_term_tap),
      .wdec_term_empty           (wdec_term_empty),
      .wdec_term_dense           (wdec_term_dense),
      .wdec_term_lane_nz         (wdec_term_lane_nz),
      .wdec_term_lane_neg        (wdec_term_lane_neg),
      .wdec_term_lane_shift      (wdec_term_lane_shift),
      .col_stall                 (col_stall),
      .loop_rd_valid             (loop_rd_valid),
      .act_rd_ready              (act_rd_ready),
      .loop_rd_buf               (loop_rd_buf),
      .loop_rd_word              (loop_rd_word),
      .loop_rd_offset            (loop_rd_offset),
      .loop_rd_mask              (loop_rd_mask),
      .loop_rd_bcast             (loop_rd_bcast),
      .loop_rd_tag               (loop_rd_tag)
  );

endmodule
