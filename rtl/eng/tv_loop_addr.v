// Read address pipeline of tv_loop.
// Every item is one term (or an end-of-pass token) with its layer config. Four
// stages turn the tap, the output tile position and the input channel into a
// word pair, a funnel offset and a lane mask, following the polyphase layout
// in full mode and the ring slot layout in streaming mode. The last stage
// holds the read until the watermark allows it and the whole pipeline stops
// while col_stall is high.
module tv_loop_addr (
    clk,
    rst_n,
    item_valid,
    item_ready,
    item_first,
    item_mode,
    item_cfg,
    item_tag,
    item_chan,
    item_tap,
    item_word,
    item_j,
    item_py,
    item_px,
    item_dead,
    item_edge,
    sched_rd_wm_tiles,
    sched_rd_wm_all,
    col_stall,
    layer_next,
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
  input wire item_valid;
  output wire item_ready;
  input wire item_first;
  input wire [TV_LOOP_MODE_W-1:0] item_mode;
  input wire [TV_LC_W-1:0] item_cfg;
  input wire [TV_TAG_W-1:0] item_tag;
  input wire [TV_CH_IDX_W-1:0] item_chan;
  input wire [TV_TAPS_W-1:0] item_tap;
  input wire [TV_ACT_ADDR_W-1:0] item_word;
  input wire [TV_SUBWORDS_W-1:0] item_j;
  input wire [2:0] item_py;
  input wire [2:0] item_px;
  input wire item_dead;
  input wire item_edge;
  input wire [TV_TILE_W-1:0] sched_rd_wm_tiles;
  input wire sched_rd_wm_all;
  input wire col_stall;
  output wire layer_next;
  output wire loop_rd_valid;
  input wire act_rd_ready;
  output reg loop_rd_buf;
  output reg [TV_ACT_ADDR_W-1:0] loop_rd_word;
  output reg [TV_OFFSET_W-1:0] loop_rd_offset;
  output reg [TV_LANES-1:0] loop_rd_mask;
  output reg loop_rd_bcast;
  output reg [TV_TAG_W-1:0] loop_rd_tag;

  // Output stage and pipeline advance
  reg out_valid;
  reg out_eop;
  reg out_wait_all;
  reg signed [TV_LOOP_REL_W-1:0] out_need;

  wire signed [TV_LOOP_REL_W-1:0] watermark = {
    {(TV_LOOP_REL_W - TV_TILE_W) {1'b0}}, sched_rd_wm_tiles
  };
  wire wm_ok = out_eop || sched_rd_wm_all || (!out_wait_all && (out_need < watermark));
  wire advance = !col_stall && (!out_valid || (wm_ok && act_rd_ready));

  assign loop_rd_valid = out_valid && wm_ok;
  assign item_ready = advance;

  // Stage 1: kernel row and column of the tap
  reg s1_valid;
  reg s1_first;
  reg [TV_LOOP_MODE_W-1:0] s1_mode;
  reg [TV_LC_W-1:0] s1_cfg;
  reg [TV_TAG_W-1:0] s1_tag;
  reg [TV_CH_IDX_W-1:0] s1_chan;
  reg [TV_TAPS_W-1:0] s1_tap;
  reg [TV_ACT_ADDR_W-1:0] s1_word;
  reg [TV_SUBWORDS_W-1:0] s1_j;
  reg [2:0] s1_py;
  reg [2:0] s1_px;
  reg s1_dead;
  reg s1_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
    end else if (advance) begin
      s1_valid <= item_valid;
      s1_first <= item_valid && item_first;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s1_mode <= item_mode;
      s1_cfg  <= item_cfg;
      s1_tag  <= item_tag;
      s1_chan <= item_chan;
      s1_tap  <= item_tap;
      s1_word <= item_word;
      s1_j    <= item_j;
      s1_py   <= item_py;
      s1_px   <= item_px;
      s1_dead <= item_dead;
      s1_edge <= item_edge;
    end
  end

  wire [TV_K_W-1:0] s1_kw = s1_cfg[TV_LC_KW+:TV_K_W];
  wire [TV_TAPS_W-1:0] s1_kw1 = {{(TV_TAPS_W - TV_K_W) {1'b0}}, s1_kw};
  wire [TV_TAPS_W-1:0] s1_kw2 = {1'b0, s1_cfg[TV_LC_KW2+:4]};
  wire [TV_TAPS_W-1:0] s1_kw3 = {1'b0, s1_cfg[TV_LC_KW3+:4]};
  wire [TV_TAPS_W-1:0] s1_kw4 = s1_cfg[TV_LC_KW4+:TV_TAPS_W];
  reg [TV_K_W-1:0] s1_ky;
  reg [TV_TAPS_W-1:0] s1_row_start;

  always @(*) begin
    if (s1_tap >= s1_kw4) begin
      s1_ky = 3'd4;
      s1_row_start = s1_kw4;
    end else if (s1_tap >= s1_kw3) begin
      s1_ky = 3'd3;
      s1_row_start = s1_kw3;
    end else if (s1_tap >= s1_kw2) begin
      s1_ky = 3'd2;
      s1_row_start = s1_kw2;
    end else if (s1_tap >= s1_kw1) begin
      s1_ky = 3'd1;
      s1_row_start = s1_kw1;
    end else begin
      s1_ky = 3'd0;
      s1_row_start = {TV_TAPS_W{1'b0}};
    end
  end

  wire [TV_TAPS_W-1:0] s1_kx = s1_tap - s1_row_start;
  wire unused_s1_kx = ^s1_kx[TV_TAPS_W-1:TV_K_W];

  // Channel times five, the odd factor of R0
  wire [TV_LOOP_CHAN5_W-1:0] s1_chan_wide = {{(TV_LOOP_CHAN5_W - TV_CH_IDX_W) {1'b0}}, s1_chan};
  wire [TV_LOOP_CHAN5_W-1:0] s1_chan_mul5 = (s1_chan_wide << 2) + s1_chan_wide;

  // Stage 2: input phase, sub-plane shift and channel base
  reg s2_valid;
  reg s2_first;
  reg [TV_LOOP_MODE_W-1:0] s2_mode;
  reg [TV_LC_W-1:0] s2_cfg;
  reg [TV_TAG_W-1:0] s2_tag;
  reg [TV_CH_IDX_W-1:0] s2_chan;
  reg [TV_K_W-1:0] s2_ky;
  reg [TV_K_W-1:0] s2_kx;
  reg [TV_ACT_ADDR_W-1:0] s2_word;
  reg [TV_SUBWORDS_W-1:0] s2_j;
  reg [2:0] s2_py;
  reg [2:0] s2_px;
  reg s2_dead;
  reg s2_edge;
  reg [TV_LOOP_CHAN5_W-1:0] s2_chan_mul5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
      s2_first <= s1_first;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s2_mode <= s1_mode;
      s2_cfg  <= s1_cfg;
      s2_tag  <= s1_tag;
      s2_chan <= s1_chan;
      s2_ky   <= s1_ky;
      s2_kx   <= s1_kx[TV_K_W-1:0];
      s2_word <= s1_word;
      s2_j    <= s1_j;
      s2_py   <= s1_py;
      s2_px   <= s1_px;
      s2_dead <= s1_dead;
      s2_edge <= s1_edge;
      s2_chan_mul5 <= s1_chan_mul5;
    end
  end

  wire [TV_PAD_W-1:0] s2_pad_y = s2_cfg[TV_LC_PADY+:TV_PAD_W];
  wire [TV_PAD_W-1:0] s2_pad_x = s2_cfg[TV_LC_PADX+:TV_PAD_W];
  wire [TV_LEVEL_W-1:0] s2_in_ly = s2_cfg[TV_LC_INLY+:TV_LEVEL_W];
  wire [TV_LEVEL_W-1:0] s2_in_lx = s2_cfg[TV_LC_INLX+:TV_LEVEL_W];
  wire [TV_ACT_ADDR_W-1:0] s2_in_pw = s2_cfg[TV_LC_INPW+:TV_ACT_ADDR_W];

  // A streaming GAPOOL term carries its input segment in py and has no tap
  wire s2_segment_read = s2_cfg[TV_LC_KIND+:TV_KIND_W] == TV_KIND_GAPOOL;
  wire [TV_LOOP_Q_W-1:0] s2_py_wide = {{(TV_LOOP_Q_W - TV_LOOP_PHASE_W) {1'b0}}, s2_py};
  wire signed [TV_LOOP_Q_W-1:0] s2_qy = s2_segment_read ? s2_py_wide :
      (s2_cfg[TV_LC_SY2] ? (s2_py_wide << 1) : s2_py_wide) +
      {{(TV_LOOP_Q_W - TV_K_W) {1'b0}}, s2_ky} - {{(TV_LOOP_Q_W - TV_PAD_W) {1'b0}}, s2_pad_y};
  wire signed [TV_LOOP_Q_W-1:0] s2_qx = (s2_cfg[TV_LC_SX2] ? {2'b00, s2_px, 1'b0} : {3'b000, s2_px}) +
      {3'b000, s2_kx} - {3'b000, s2_pad_x};
  wire [2:0] s2_phase_mask_y = ~(3'b111 << s2_in_ly);
  wire [2:0] s2_phase_mask_x = ~(3'b111 << s2_in_lx);
  wire [17:0] s2_chan_base = s2_chan * s2_in_pw;
  wire unused_s2_chan_base = ^s2_chan_base[17:TV_ACT_ADDR_W+1];

  // Streaming: slot of the kernel column and the channel's line offset
  wire [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] s2_tap_bases = s2_cfg[TV_LC_TAPBASE+:TV_STREAM_TAPS*TV_ACT_ADDR_W];
  wire [TV_STREAM_TAPS-1:0] s2_tap_live = s2_cfg[TV_LC_TAPLIVE+:TV_STREAM_TAPS];
  wire [TV_LOOP_ROW_SHIFT_W-1:0] s2_row_shift = s2_cfg[TV_LC_ROWSHIFT+:TV_LOOP_ROW_SHIFT_W];
  reg [TV_ACT_ADDR_W-1:0] s2_slot_base;
  reg s2_live;
  integer tap;

  // A column past the last tap reads tap 0
  always @(*) begin
    s2_slot_base = s2_tap_bases[0+:TV_ACT_ADDR_W];
    s2_live = s2_tap_live[0];
    for (tap = 1; tap < TV_STREAM_TAPS; tap = tap + 1) begin
      if (s2_kx == tap[TV_K_W-1:0]) begin
        s2_slot_base = s2_tap_bases[tap*TV_ACT_ADDR_W+:TV_ACT_ADDR_W];
        s2_live = s2_tap_live[tap];
      end
    end
    if (s2_segment_read) begin
      s2_slot_base = s2_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W];
      s2_live = 1'b1;
    end
  end

  wire [TV_LOOP_LINE_W-1:0] s2_chan_bytes = {
    {(TV_LOOP_LINE_W - TV_LOOP_CHAN5_W) {1'b0}}, s2_chan_mul5
  } << s2_row_shift;

  // Stage 3: sub-plane base, run start and column validity
  reg s3_valid;
  reg s3_first;
  reg [TV_LOOP_MODE_W-1:0] s3_mode;
  reg [TV_LC_W-1:0] s3_cfg;
  reg [TV_TAG_W-1:0] s3_tag;
  reg [TV_CH_IDX_W-1:0] s3_chan;
  reg [2:0] s3_phase_y;
  reg [2:0] s3_phase_x;
  reg signed [TV_LOOP_Q_W-1:0] s3_shift_y;
  reg signed [TV_LOOP_Q_W-1:0] s3_shift_x;
  reg [TV_ACT_ADDR_W:0] s3_chan_base;
  reg [TV_ACT_ADDR_W-1:0] s3_word;
  reg [TV_SUBWORDS_W-1:0] s3_j;
  reg s3_dead;
  reg s3_edge;
  reg [TV_ACT_ADDR_W-1:0] s3_slot_base;
  reg s3_live;
  reg [TV_LOOP_LINE_W-1:0] s3_chan_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_first <= 1'b0;
    end else if (advance) begin
      s3_valid <= s2_valid;
      s3_first <= s2_first;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s3_mode       <= s2_mode;
      s3_cfg        <= s2_cfg;
      s3_tag        <= s2_tag;
      s3_chan       <= s2_chan;
      s3_phase_y    <= s2_qy[2:0] & s2_phase_mask_y;
      s3_phase_x    <= s2_qx[2:0] & s2_phase_mask_x;
      s3_shift_y    <= s2_qy >>> s2_in_ly;
      s3_shift_x    <= s2_qx >>> s2_in_lx;
      s3_chan_base  <= s2_chan_base[TV_ACT_ADDR_W:0];
      s3_word       <= s2_word;
      s3_j          <= s2_j;
      s3_dead       <= s2_dead;
      s3_edge       <= s2_edge;
      s3_slot_base  <= s2_slot_base;
      s3_live       <= s2_live;
      s3_chan_bytes <= s2_chan_bytes;
    end
  end

  wire [TV_LEVEL_W-1:0] s3_in_lx = s3_cfg[TV_LC_INLX+:TV_LEVEL_W];
  wire [TV_PITCH_LOG2_W-1:0] s3_pitch_log2 = s3_cfg[TV_LC_PITCH+:TV_PITCH_LOG2_W];
  wire [TV_SUBWORDS_W-1:0] s3_sub_words = s3_cfg[TV_LC_SUBWORDS+:TV_SUBWORDS_W];
  wire [5:0] s3_sub_plane = ({3'b000, s3_phase_y} << s3_in_lx) | {3'b000, s3_phase_x};
  wire [11:0] s3_sub_base = s3_sub_plane * s3_sub_words;
  wire signed [TV_LOOP_BYTE_W-1:0] s3_shift_y_wide = {
    {(TV_LOOP_BYTE_W - TV_LOOP_Q_W) {s3_shift_y[TV_LOOP_Q_W-1]}}, s3_shift_y
  };
  wire signed [TV_LOOP_BYTE_W-1:0] s3_shift_x_wide = {
    {(TV_LOOP_BYTE_W - TV_LOOP_Q_W) {s3_shift_x[TV_LOOP_Q_W-1]}}, s3_shift_x
  };
  wire signed [TV_LOOP_BYTE_W-1:0] s3_run_start = $signed(
      {1'b0, s3_j, 6'd0}
  ) + (s3_shift_y_wide <<< s3_pitch_log2) + s3_shift_x_wide;
  wire [2:0] s3_row_shift = 3'd6 - s3_pitch_log2;
  wire signed [TV_LOOP_ROW_W-1:0] s3_row_base = $signed(
      {1'b0, ({4'd0, s3_j} << s3_row_shift)}
  ) + {{(TV_LOOP_ROW_W - TV_LOOP_Q_W) {s3_shift_y[TV_LOOP_Q_W-1]}}, s3_shift_y};

  // Columns 0..63 whose source column lies inside the pitch
  wire [7:0] s3_pitch = 8'd1 << s3_pitch_log2;
  wire signed [8:0] s3_pitch_signed = $signed({1'b0, s3_pitch});
  wire signed [8:0] s3_shift_x_9 = {{(9 - TV_LOOP_Q_W) {s3_shift_x[TV_LOOP_Q_W-1]}}, s3_shift_x};
  reg [TV_LANES-1:0] s3_col_ok;
  reg signed [8:0] s3_column;
  integer c;

  always @(*) begin
    for (c = 0; c < TV_LANES; c = c + 1) begin
      s3_column = $signed(c[8:0]) + s3_shift_x_9;
      s3_col_ok[c] = !s3_column[8] && (s3_column < s3_pitch_signed);
    end
  end

  // Streaming line: segment and channel offsets, slot base plus row shift,
  // and the lanes whose source row lies in 0..R0-1
  wire [TV_LOOP_LINE_W-1:0] s3_seg_bytes = {
    {(TV_LOOP_LINE_W - TV_LOOP_SEG_BYTES_W) {1'b0}}, s3_cfg[TV_LC_SEGBYTES+:TV_LOOP_SEG_BYTES_W]
  };
  wire [TV_LOOP_LINE_W-1:0] s3_line_offset = (s3_phase_y[0] ? s3_seg_bytes : {TV_LOOP_LINE_W{1'b0}}) +
      (s3_phase_y[1] ? (s3_seg_bytes << 1) : {TV_LOOP_LINE_W{1'b0}}) +
      (s3_phase_y[2] ? (s3_seg_bytes << 2) : {TV_LOOP_LINE_W{1'b0}}) + s3_chan_bytes;
  wire [TV_LOOP_LINE_W-1:0] s3_line_base = {s3_slot_base, {TV_OFFSET_W{1'b0}}} + {
    {(TV_LOOP_LINE_W - TV_LOOP_Q_W) {s3_shift_y[TV_LOOP_Q_W-1]}}, s3_shift_y
  };
  wire signed [TV_LOOP_LANE_W-1:0] s3_shift_lane = {
    {(TV_LOOP_LANE_W - TV_LOOP_Q_W) {s3_shift_y[TV_LOOP_Q_W-1]}}, s3_shift_y
  };
  wire signed [TV_LOOP_LANE_W-1:0] s3_rows_lane = $signed(
      {{(TV_LOOP_LANE_W - TV_SUBROWS_W) {1'b0}}, s3_cfg[TV_LC_SUBROWS+:TV_SUBROWS_W]}
  );
  wire signed [TV_LOOP_LANE_W-1:0] s3_lane_low = s3_shift_lane[TV_LOOP_LANE_W-1] ? -s3_shift_lane :
      {TV_LOOP_LANE_W{1'b0}};
  wire signed [TV_LOOP_LANE_W-1:0] s3_lane_high = s3_shift_lane[TV_LOOP_LANE_W-1] ? s3_rows_lane :
      s3_rows_lane - s3_shift_lane;

  // Stage 4: word pair, offset and lane mask
  reg s4_valid;
  reg s4_first;
  reg [TV_LOOP_MODE_W-1:0] s4_mode;
  reg [TV_LC_W-1:0] s4_cfg;
  reg [TV_TAG_W-1:0] s4_tag;
  reg [TV_CH_IDX_W-1:0] s4_chan;
  reg [TV_ACT_ADDR_W:0] s4_chan_base;
  reg [11:0] s4_sub_base;
  reg signed [TV_LOOP_BYTE_W-1:0] s4_run_start;
  reg signed [TV_LOOP_ROW_W-1:0] s4_row_base;
  reg [TV_LANES-1:0] s4_col_ok;
  reg [TV_ACT_ADDR_W-1:0] s4_word;
  reg s4_last_word;
  reg s4_dead;
  reg [TV_LOOP_LINE_W-1:0] s4_line_offset;
  reg [TV_LOOP_LINE_W-1:0] s4_line_base;
  reg signed [TV_LOOP_LANE_W-1:0] s4_lane_low;
  reg signed [TV_LOOP_LANE_W-1:0] s4_lane_high;

  // TPOOL and GRU reads come with their word, and their edge flag marks
  // the word whose tail lanes are masked
  wire s3_given_word = (s3_mode == TV_LOOP_MODE_SLOT) || (s3_mode == TV_LOOP_MODE_ELEMENT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_first <= 1'b0;
    end else if (advance) begin
      s4_valid <= s3_valid;
      s4_first <= s3_first;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s4_mode        <= s3_mode;
      s4_cfg         <= s3_cfg;
      s4_tag         <= s3_tag;
      s4_chan        <= s3_chan;
      s4_chan_base   <= s3_chan_base + {1'b0, s3_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W]};
      s4_sub_base    <= s3_sub_base;
      s4_run_start   <= s3_run_start;
      s4_row_base    <= s3_row_base;
      s4_col_ok      <= s3_col_ok;
      s4_word        <= s3_word;
      s4_last_word   <= s3_given_word ? s3_edge : (s3_j == s3_sub_words - 1'b1);
      s4_dead        <= s3_dead || ((s3_mode == TV_LOOP_MODE_LINE) && !s3_live);
      s4_line_offset <= s3_line_offset;
      s4_line_base   <= s3_line_base;
      s4_lane_low    <= s3_lane_low;
      s4_lane_high   <= s3_lane_high;
    end
  end

  wire [TV_SUBROWS_W-1:0] s4_sub_rows = s4_cfg[TV_LC_SUBROWS+:TV_SUBROWS_W];
  wire [TV_PITCH_LOG2_W-1:0] s4_pitch_log2 = s4_cfg[TV_LC_PITCH+:TV_PITCH_LOG2_W];
  wire [TV_LOOP_TAIL_W-1:0] s4_tail = s4_cfg[TV_LC_TAIL+:TV_LOOP_TAIL_W];
  wire signed [TV_LOOP_REL_W-1:0] s4_rel = $signed(
      {1'b0, s4_sub_base[TV_LOOP_REL_W-2:0]}
  ) + {{(TV_LOOP_REL_W - TV_LOOP_BYTE_W + 6) {s4_run_start[TV_LOOP_BYTE_W-1]}},
       s4_run_start[TV_LOOP_BYTE_W-1:6]};
  wire signed [TV_LOOP_REL_W-1:0] s4_tap_word = s4_rel + $signed({1'b0, s4_chan_base});
  wire unused_s4 = ^{s4_sub_base[11], s4_tap_word[TV_LOOP_REL_W-1:TV_ACT_ADDR_W]};

  // Rows of the word, up to eight when the pitch is 8 bytes
  wire signed [TV_LOOP_ROW_W-1:0] s4_rows = $signed(
      {{(TV_LOOP_ROW_W - TV_SUBROWS_W) {1'b0}}, s4_sub_rows}
  );
  reg [7:0] s4_row_ok;
  reg signed [TV_LOOP_ROW_W-1:0] s4_row;
  integer m;

  always @(*) begin
    for (m = 0; m < 8; m = m + 1) begin
      s4_row = s4_row_base + $signed(m[TV_LOOP_ROW_W-1:0]);
      s4_row_ok[m] = !s4_row[TV_LOOP_ROW_W-1] && (s4_row < s4_rows);
    end
  end

  reg [TV_LANES-1:0] s4_tap_mask;
  reg [TV_LANES-1:0] s4_tail_mask;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < TV_LANES; lane = lane + 1) begin
      case (s4_pitch_log2)
        3'd3: s4_tap_mask[lane] = !(s4_row_ok[lane/8] && s4_col_ok[lane%8]);
        3'd4: s4_tap_mask[lane] = !(s4_row_ok[lane/16] && s4_col_ok[lane%16]);
        3'd5: s4_tap_mask[lane] = !(s4_row_ok[lane/32] && s4_col_ok[lane%32]);
        default: s4_tap_mask[lane] = !(s4_row_ok[0] && s4_col_ok[lane]);
      endcase
      s4_tail_mask[lane] = s4_last_word && (lane >= s4_tail);
    end
  end

  wire [TV_LOOP_LINE_W-1:0] s4_line_byte = s4_line_base + s4_line_offset;
  reg [TV_LANES-1:0] s4_line_mask;
  integer row;

  always @(*) begin
    for (row = 0; row < TV_LANES; row = row + 1) begin
      s4_line_mask[row] = s4_dead || ($signed(row[TV_LOOP_LANE_W-1:0]) < s4_lane_low) ||
          ($signed(row[TV_LOOP_LANE_W-1:0]) >= s4_lane_high);
    end
  end

  wire [TV_ACT_ADDR_W-1:0] s4_vector_word = s4_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W] +
      {{(TV_ACT_ADDR_W - TV_CH_IDX_W + TV_OFFSET_W) {1'b0}}, s4_chan[TV_CH_IDX_W-1:TV_OFFSET_W]};

  // The first read of a layer moves into the output register here. Every read
  // of the layer before has left by now, so tv_sched can switch the watermark
  // to the new layer's producer before this read is checked against it.
  assign layer_next = advance && s4_first;

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= s4_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      loop_rd_buf <= s4_cfg[TV_LC_INBUF];
      loop_rd_tag <= s4_tag;
      out_eop <= s4_mode == TV_LOOP_MODE_EOP;
      out_wait_all <= (s4_mode == TV_LOOP_MODE_VECTOR) || (s4_mode == TV_LOOP_MODE_LINE) ||
          (s4_mode == TV_LOOP_MODE_SLOT) || (s4_mode == TV_LOOP_MODE_ELEMENT);
      case (s4_mode)
        TV_LOOP_MODE_TAP: begin
          loop_rd_word   <= s4_tap_word[TV_ACT_ADDR_W-1:0];
          loop_rd_offset <= s4_run_start[TV_OFFSET_W-1:0];
          loop_rd_mask   <= s4_tap_mask | s4_tail_mask;
          loop_rd_bcast  <= 1'b0;
          out_need       <= s4_rel + 1'b1;
        end
        TV_LOOP_MODE_WORD: begin
          loop_rd_word   <= s4_chan_base[TV_ACT_ADDR_W-1:0] + s4_word;
          loop_rd_offset <= {TV_OFFSET_W{1'b0}};
          loop_rd_mask   <= s4_tail_mask;
          loop_rd_bcast  <= 1'b0;
          out_need       <= $signed({2'b00, s4_word}) + 1'b1;
        end
        TV_LOOP_MODE_VECTOR: begin
          loop_rd_word   <= s4_vector_word;
          loop_rd_offset <= s4_chan[5:0];
          loop_rd_mask   <= {TV_LANES{1'b0}};
          loop_rd_bcast  <= 1'b1;
          out_need       <= {TV_LOOP_REL_W{1'b0}};
        end
        TV_LOOP_MODE_LINE: begin
          loop_rd_word   <= s4_line_byte[TV_LOOP_LINE_W-1:TV_OFFSET_W];
          loop_rd_offset <= s4_line_byte[TV_OFFSET_W-1:0];
          loop_rd_mask   <= s4_line_mask;
          loop_rd_bcast  <= 1'b0;
          out_need       <= {TV_LOOP_REL_W{1'b0}};
        end
        TV_LOOP_MODE_SLOT: begin
          loop_rd_word   <= s4_word;
          loop_rd_offset <= {TV_OFFSET_W{1'b0}};
          loop_rd_mask   <= s4_dead ? {TV_LANES{1'b1}} : s4_tail_mask;
          loop_rd_bcast  <= 1'b0;
          out_need       <= {TV_LOOP_REL_W{1'b0}};
        end
        TV_LOOP_MODE_ELEMENT: begin
          loop_rd_word   <= s4_word;
          loop_rd_offset <= s4_chan[TV_OFFSET_W-1:0];
          loop_rd_mask   <= s4_dead ? {TV_LANES{1'b1}} : s4_tail_mask;
          loop_rd_bcast  <= 1'b1;
          out_need       <= {TV_LOOP_REL_W{1'b0}};
        end
        default: begin
          loop_rd_word   <= {TV_ACT_ADDR_W{1'b0}};
          loop_rd_offset <= {TV_OFFSET_W{1'b0}};
          loop_rd_mask   <= {TV_LANES{1'b1}};
          loop_rd_bcast  <= 1'b0;
          out_need       <= {TV_LOOP_REL_W{1'b0}};
        end
      endcase
    end
  end

endmodule
