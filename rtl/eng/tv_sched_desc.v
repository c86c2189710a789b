// Header and layer descriptor decoder of tv_sched. A slot word is registered,
// decoded into levels, plane sizes and image offsets, then compared against
// the limits. For layer words we keep the running level, channel count and
// buffer, and in a streaming model the running end of the rings in each
// buffer, so the same logic serves the check pass and the hand-off pass.
module tv_sched_desc (
    clk,
    rst_n,
    restart,
    word_valid,
    word_header,
    word_last,
    word,
    loaded_bytes,
    wp,
    region_base0,
    region_base1,
    result_valid,
    result_ok,
    n_layers,
    n_classes,
    ly0,
    lx0,
    stream,
    warmup,
    sub_rows,
    pitch_log2,
    sub_words,
    kind,
    kh,
    kw,
    sy2,
    sx2,
    pad_y,
    pad_x,
    clamp,
    relu6_max,
    in_ch,
    out_ch,
    w_offset,
    w_bytes,
    p_offset,
    in_buf,
    in_ly,
    in_lx,
    out_ly,
    out_lx,
    in_plane_words,
    out_plane_words,
    in_vector,
    out_vector,
    last,
    first,
    ring_depth,
    ring_words,
    tpool_n,
    ring_abs,
    span,
    slot_word,
    out_word,
    ring_bitmap,
    step_words,
    w8,
    h_word
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  // Group width and field constants
  localparam integer GROUPS_W = TV_CH_W - TV_OFFSET_W;
  localparam [TV_K_W-1:0] KERNEL_ONE = {{(TV_K_W - 1) {1'b0}}, 1'b1};
  localparam integer PAD_MAX = TV_K_MAX - 1;
  localparam [TV_ACT_ADDR_W-1:0] WORDS_ONE = {{(TV_ACT_ADDR_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire word_valid;
  input wire word_header;
  input wire word_last;
  input wire [255:0] word;
  input wire [TV_BYTES_W-1:0] loaded_bytes;
  input wire [TV_RING_SLOT_W-1:0] wp;
  input wire [TV_ACT_ADDR_W-1:0] region_base0;
  input wire [TV_ACT_ADDR_W-1:0] region_base1;
  output reg result_valid;
  output reg result_ok;

  // Header
  output reg [5:0] n_layers;
  output reg [4:0] n_classes;
  output reg [1:0] ly0;
  output reg [1:0] lx0;
  output reg stream;
  output reg [TV_WARMUP_W-1:0] warmup;
  output reg [5:0] sub_rows;
  output reg [2:0] pitch_log2;
  output reg [5:0] sub_words;

  // Layer configuration
  output reg [3:0] kind;
  output reg [2:0] kh;
  output reg [2:0] kw;
  output reg sy2;
  output reg sx2;
  output reg [2:0] pad_y;
  output reg [2:0] pad_x;
  output reg [1:0] clamp;
  output reg [7:0] relu6_max;
  output reg [8:0] in_ch;
  output reg [8:0] out_ch;
  output reg [15:0] w_offset;
  output reg [15:0] w_bytes;
  output reg [15:0] p_offset;
  output reg in_buf;
  output reg [1:0] in_ly;
  output reg [1:0] in_lx;
  output reg [1:0] out_ly;
  output reg [1:0] out_lx;
  output reg [9:0] in_plane_words;
  output reg [9:0] out_plane_words;
  output reg in_vector;
  output reg out_vector;
  output reg last;
  output reg first;

  // Ring of a streaming layer, words absolute
  output reg [TV_RING_DEPTH_W-1:0] ring_depth;
  output reg [TV_RING_WORDS_W-1:0] ring_words;
  output reg [TV_TPOOL_N_W-1:0] tpool_n;
  output reg [TV_ACT_ADDR_W-1:0] ring_abs;
  output reg [TV_SCHED_OFFSET_W-1:0] span;
  output reg [TV_ACT_ADDR_W-1:0] slot_word;
  output reg [TV_ACT_ADDR_W-1:0] out_word;
  output reg ring_bitmap;
  output reg [TV_RING_WORDS_W-1:0] step_words;
  output reg w8;
  output wire [TV_ACT_ADDR_W-1:0] h_word;

  // Registered slot word
  reg                      valid_s1;
  reg                      header_s1;
  reg                      last_s1;
  reg [TV_SLOT_WORD_W-1:0] word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      header_s1 <= 1'b0;
      last_s1   <= 1'b0;
      word_s1   <= {TV_SLOT_WORD_W{1'b0}};
    end else begin
      valid_s1 <= word_valid;
      if (word_valid) begin
        header_s1 <= word_header;
        last_s1   <= word_last;
        word_s1   <= word;
      end
    end
  end

  // Image limit and footprint kept from the header
  reg [TV_BYTES_W-1:0] image_limit;
  reg [TV_FOOT_W-1:0] foot0;
  reg [TV_FOOT_W-1:0] foot1;

  // Running state of the layer walk
  reg [TV_LEVEL_W-1:0] run_ly;
  reg [TV_LEVEL_W-1:0] run_lx;
  reg [TV_CH_W-1:0] run_ch;
  reg run_vector;
  reg run_buf;
  reg run_ring_buf;
  reg run_first;
  reg [TV_SCHED_OFFSET_W-1:0] run_end0;
  reg [TV_SCHED_OFFSET_W-1:0] run_end1;

  // Header fields
  wire [31:0] h_magic = word_s1[TV_IMG_MAGIC_LSB+:32];
  wire [7:0] h_layers = word_s1[TV_IMG_NLAYERS_LSB+:8];
  wire [7:0] h_classes = word_s1[TV_IMG_NCLASSES_LSB+:8];
  wire [3:0] h_ly0 = word_s1[TV_IMG_LY0_LSB+:4];
  wire [3:0] h_lx0 = word_s1[TV_IMG_LX0_LSB+:4];
  wire [TV_BYTES_W-1:0] h_bytes = word_s1[TV_IMG_BYTES_LSB+:TV_BYTES_W];
  wire h_stream = word_s1[TV_IMG_STREAM];
  wire [TV_FOOT_W-1:0] h_foot0 = word_s1[TV_IMG_FOOT0_LSB+:TV_FOOT_W];
  wire [TV_FOOT_W-1:0] h_foot1 = word_s1[TV_IMG_FOOT1_LSB+:TV_FOOT_W];
  wire [2:0] h_level_sum = h_ly0[2:0] + h_lx0[2:0];
  wire [TV_SCHED_SUM_W-1:0] h_table_end = {4'd0, h_layers + 8'd1, 5'd0} + 17'd8;

  // Layer fields
  wire [TV_KIND_W-1:0] d_kind = word_s1[TV_LD_KIND_LSB+:TV_KIND_W];
  wire [TV_K_W-1:0] d_kh = word_s1[TV_LD_KH_LSB+:TV_K_W];
  wire [TV_K_W-1:0] d_kw = word_s1[TV_LD_KW_LSB+:TV_K_W];
  wire d_sy2 = word_s1[TV_LD_SY2];
  wire d_sx2 = word_s1[TV_LD_SX2];
  wire [TV_PAD_W-1:0] d_pad_y = word_s1[TV_LD_PADY_LSB+:TV_PAD_W];
  wire [TV_PAD_W-1:0] d_pad_x = word_s1[TV_LD_PADX_LSB+:TV_PAD_W];
  wire [1:0] d_clamp = word_s1[TV_LD_CLAMP_LSB+:2];
  wire [TV_ACT_W-1:0] d_relu6 = word_s1[TV_LD_RELU6_LSB+:TV_ACT_W];
  wire [TV_CH_W-1:0] d_in_ch = {1'b0, word_s1[TV_LD_INCH_LSB+:8]} + 1'b1;
  wire [TV_CH_W-1:0] d_out_ch = {1'b0, word_s1[TV_LD_OUTCH_LSB+:8]} + 1'b1;
  wire [TV_BYTES_W-1:0] d_w_offset = word_s1[TV_LD_WOFF_LSB+:TV_BYTES_W];
  wire [TV_BYTES_W-1:0] d_w_bytes = word_s1[TV_LD_WBYTES_LSB+:TV_BYTES_W];
  wire [TV_BYTES_W-1:0] d_p_offset = word_s1[TV_LD_POFF_LSB+:TV_BYTES_W];
  wire d_ring_buf = word_s1[TV_LD_RING_BUF];
  wire d_bitmap = word_s1[TV_LD_RING_BITMAP];
  wire [TV_RING_DEPTH_W-1:0] d_depth = word_s1[TV_LD_RING_DEPTH_LSB+:TV_RING_DEPTH_W];
  wire [TV_RING_WORDS_W-1:0] d_words = word_s1[TV_LD_RING_WORDS_LSB+:TV_RING_WORDS_W];
  wire [TV_TPOOL_N_W-1:0] d_tpool_n = word_s1[TV_LD_TPOOL_N_LSB+:TV_TPOOL_N_W];
  wire d_out_buf = word_s1[TV_LD_OUT_BUF];
  wire d_w8 = word_s1[TV_LD_W8];

  wire d_is_conv = (d_kind == TV_KIND_CONV) || (d_kind == TV_KIND_DWCONV) ||
      (d_kind == TV_KIND_PWCONV);
  wire d_is_fc = (d_kind == TV_KIND_FC);
  wire d_is_tpool = (d_kind == TV_KIND_TPOOL);
  wire d_is_gru = (d_kind == TV_KIND_GRU);
  wire d_vector_in = d_is_fc || d_is_tpool || d_is_gru;
  wire d_out_vector = (d_kind == TV_KIND_GAPOOL) || d_vector_in;
  wire d_same_ch = (d_kind == TV_KIND_DWCONV) || (d_kind == TV_KIND_AVGPOOL) ||
      (d_kind == TV_KIND_GAPOOL) || d_is_tpool;
  wire [TV_LEVEL_W-1:0] d_out_ly = run_ly - {1'b0, d_sy2 && !d_out_vector};
  wire [TV_LEVEL_W-1:0] d_out_lx = run_lx - {1'b0, d_sx2 && !d_out_vector && !stream};
  wire [2:0] d_in_level = run_ly + run_lx;
  wire [2:0] d_out_level = d_out_ly + d_out_lx;
  wire [2:0] d_in_groups = d_in_ch[8:6] + {2'd0, |d_in_ch[5:0]};
  wire [2:0] d_out_groups = d_out_ch[8:6] + {2'd0, |d_out_ch[5:0]};
  wire [11:0] d_dense_words = d_out_groups * d_in_ch;

  // Streaming layer rules on the fields alone
  wire d_time_kernel = d_is_conv || (d_kind == TV_KIND_AVGPOOL);
  wire d_kernel_1x1 = (d_kh == KERNEL_ONE) && (d_kw == KERNEL_ONE);
  wire d_pad_none = (d_pad_y == {TV_PAD_W{1'b0}}) && (d_pad_x == {TV_PAD_W{1'b0}});
  wire [TV_RING_DEPTH_W-1:0] d_kw_wide = {{(TV_RING_DEPTH_W - TV_K_W) {1'b0}}, d_kw};
  wire d_depth_ok = (d_depth != {TV_RING_DEPTH_W{1'b0}}) &&
      (d_depth <= TV_RING_DEPTH_MAX[TV_RING_DEPTH_W-1:0]);
  wire d_time_ok = !d_time_kernel || ((d_pad_x == d_kw - 1'b1) && (d_depth >= d_kw_wide));
  wire d_tpool_ok = !d_is_tpool || (d_kernel_1x1 && d_pad_none &&
      (d_tpool_n != {TV_TPOOL_N_W{1'b0}}) &&
      (d_tpool_n <= TV_TPOOL_N_MAX[TV_TPOOL_N_W-1:0]) && (d_depth >= d_tpool_n));
  wire after_gru;
  wire d_ring_order = run_first ? !d_ring_buf : (after_gru || (d_ring_buf != run_ring_buf));
  wire d_bitmap_ok = !d_bitmap || (d_is_conv && (d_words != {TV_RING_WORDS_W{1'b0}}));
  wire d_stream_ok = d_depth_ok && d_time_ok && d_tpool_ok && d_ring_order && d_bitmap_ok &&
      (!last_s1 || (d_out_buf != d_ring_buf));

  // Slot words left for the step once the bitmap word is set aside
  wire [TV_RING_WORDS_W-1:0] d_step_room = d_words - {{(TV_RING_WORDS_W - 1) {1'b0}}, d_bitmap};

  // One step of the input: R0 << ly bytes per channel, R0 << ly = 5 << (3 - LY0 + ly)
  wire [TV_LEVEL_W-1:0] d_line_log2 = TV_LEVEL_MAX[TV_LEVEL_W-1:0] - ly0 + run_ly;
  wire [TV_SCHED_OFFSET_W-1:0] d_in_ch_wide = {{(TV_SCHED_OFFSET_W - TV_CH_W) {1'b0}}, d_in_ch};
  wire [TV_SCHED_OFFSET_W-1:0] d_ch_times5 = d_in_ch_wide + (d_in_ch_wide << 2);
  wire [TV_SCHED_OFFSET_W-1:0] d_step_bytes = d_ch_times5 << d_line_log2;

  // A write pointer is below R, so a legal ring keeps the slot offset below 768
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_SCHED_OFFSET_W-1:0] d_slot_offset = wp * d_words;
  /* verilator lint_on UNUSEDSIGNAL */

  // Word counts of an input and an output
  wire [TV_ACT_ADDR_W-1:0] d_in_groups_wide = {{(TV_ACT_ADDR_W - GROUPS_W) {1'b0}}, d_in_groups};
  wire [TV_ACT_ADDR_W-1:0] d_out_groups_wide = {{(TV_ACT_ADDR_W - GROUPS_W) {1'b0}}, d_out_groups};
  wire [TV_ACT_ADDR_W-1:0] sub_words_wide = {{(TV_ACT_ADDR_W - TV_SUBWORDS_W) {1'b0}}, sub_words};

  // Decoded layer, second stage
  reg valid_s2;
  reg header_s2;
  reg last_s2;
  reg header_ok_s2;
  reg size_ok_s2;
  reg fields_ok_s2;
  reg [TV_KIND_W-1:0] kind_s2;
  reg [TV_LD_OUT_BUF:0] raw_s2;
  reg [TV_CH_W-1:0] in_ch_s2;
  reg [TV_CH_W-1:0] out_ch_s2;
  reg [TV_ACT_ADDR_W-1:0] in_words_s2;
  reg [TV_ACT_ADDR_W-1:0] out_words_s2;
  reg out_vector_s2;
  reg weights_s2;
  reg [TV_LEVEL_W-1:0] out_ly_s2;
  reg [TV_LEVEL_W-1:0] out_lx_s2;
  reg [TV_SCHED_SUM_W-1:0] w_end_s2;
  reg [TV_SCHED_SUM_W-1:0] p_end_s2;
  reg [TV_SCHED_SUM_W-1:0] dense_bytes_s2;
  reg [TV_BYTES_W-1:0] w_bytes_s2;
  reg [2:0] header_level_s2;
  reg header_stream_ok_s2;
  reg stream_ok_s2;
  reg [TV_SCHED_OFFSET_W-1:0] span_s2;
  reg [TV_ACT_ADDR_W-1:0] slot_offset_s2;
  reg [TV_SCHED_OFFSET_W-1:0] step_bytes_s2;
  reg [TV_RING_WORDS_W-1:0] step_room_s2;
  reg conv_s2;
  reg [GROUPS_W-1:0] in_groups_s2;
  reg [GROUPS_W-1:0] out_groups_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      header_s2 <= 1'b0;
      last_s2 <= 1'b0;
      header_ok_s2 <= 1'b0;
      size_ok_s2 <= 1'b0;
      fields_ok_s2 <= 1'b0;
      kind_s2 <= {TV_KIND_W{1'b0}};
      raw_s2 <= {(TV_LD_OUT_BUF + 1) {1'b0}};
      in_ch_s2 <= {TV_CH_W{1'b0}};
      out_ch_s2 <= {TV_CH_W{1'b0}};
      in_words_s2 <= {TV_ACT_ADDR_W{1'b0}};
      out_words_s2 <= {TV_ACT_ADDR_W{1'b0}};
      out_vector_s2 <= 1'b0;
      weights_s2 <= 1'b0;
      out_ly_s2 <= {TV_LEVEL_W{1'b0}};
      out_lx_s2 <= {TV_LEVEL_W{1'b0}};
      w_end_s2 <= {TV_SCHED_SUM_W{1'b0}};
      p_end_s2 <= {TV_SCHED_SUM_W{1'b0}};
      dense_bytes_s2 <= {TV_SCHED_SUM_W{1'b0}};
      w_bytes_s2 <= {TV_BYTES_W{1'b0}};
      header_level_s2 <= 3'd0;
      header_stream_ok_s2 <= 1'b0;
      stream_ok_s2 <= 1'b0;
      span_s2 <= {TV_SCHED_OFFSET_W{1'b0}};
      slot_offset_s2 <= {TV_ACT_ADDR_W{1'b0}};
      step_bytes_s2 <= {TV_SCHED_OFFSET_W{1'b0}};
      step_room_s2 <= {TV_RING_WORDS_W{1'b0}};
      conv_s2 <= 1'b0;
      in_groups_s2 <= {GROUPS_W{1'b0}};
      out_groups_s2 <= {GROUPS_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        header_s2 <= header_s1;
        last_s2 <= last_s1;
        raw_s2 <= word_s1[TV_LD_OUT_BUF:0];

        // Header rules
        header_ok_s2 <= (h_magic == TV_IMG_MAGIC) && (h_layers >= 8'd1) &&
            (h_layers <= TV_MAX_LAYERS[7:0]) && (h_classes >= 8'd1) &&
            (h_classes <= TV_MAX_CLASSES[7:0]) && (h_ly0 <= TV_LEVEL_MAX[3:0]) &&
            (h_lx0 <= TV_LEVEL_MAX[3:0]) && (h_bytes[2:0] == 3'd0) &&
            (h_bytes >= TV_IMAGE_MIN_BYTES[TV_BYTES_W-1:0]) &&
            ({1'b0, h_bytes} <= TV_IMAGE_MAX_BYTES[TV_BYTES_W:0]) &&
            (h_table_end <= {1'b0, h_bytes});
        size_ok_s2 <= (h_bytes == loaded_bytes);
        header_level_s2 <= h_level_sum;
        header_stream_ok_s2 <= ({1'b0, h_foot0} <= TV_SCHED_FOOT_MAX) &&
            ({1'b0, h_foot1} <= TV_SCHED_FOOT_MAX) && (!h_stream || (h_lx0 == 4'd0));

        // Layer rules that need no arithmetic
        fields_ok_s2 <= (d_kind <= (stream ? TV_KIND_GRU : TV_KIND_FC)) && (d_kh >= KERNEL_ONE) &&
            (d_kh <= TV_K_MAX[TV_K_W-1:0]) && (d_kw >= KERNEL_ONE) && (d_kw <= TV_K_MAX[TV_K_W-1:0]) &&
            (d_pad_y <= PAD_MAX[TV_PAD_W-1:0]) && (d_pad_x <= PAD_MAX[TV_PAD_W-1:0]) &&
            !d_relu6[TV_ACT_W-1] && (d_in_ch == run_ch) &&
            ((d_kind != TV_KIND_PWCONV) || (d_kernel_1x1 && d_pad_none)) &&
            (!d_same_ch || (d_in_ch == d_out_ch)) &&
            (d_vector_in ? (run_vector && d_kernel_1x1) : !run_vector) &&
            (d_out_vector ? (!d_sy2 && !d_sx2) :
             ((!d_sy2 || (run_ly != {TV_LEVEL_W{1'b0}})) &&
              (!d_sx2 || stream || (run_lx != {TV_LEVEL_W{1'b0}})))) &&
            (d_p_offset[2:0] == 3'd0) && (!d_is_fc || (d_w_offset[4:0] == 5'd0)) &&
            (!last_s1 || (d_out_vector && (d_out_ch == {4'd0, n_classes})));
        kind_s2 <= d_kind;
        in_ch_s2 <= d_in_ch;
        out_ch_s2 <= d_out_ch;
        if (stream) begin
          in_words_s2  <= run_vector ? d_in_groups_wide : WORDS_ONE << run_ly;
          out_words_s2 <= d_out_vector ? d_out_groups_wide : WORDS_ONE << d_out_ly;
        end else begin
          in_words_s2  <= run_vector ? d_in_groups_wide : sub_words_wide << d_in_level;
          out_words_s2 <= d_out_vector ? d_out_groups_wide : sub_words_wide << d_out_level;
        end
        in_groups_s2 <= d_in_groups;
        out_groups_s2 <= d_out_groups;
        stream_ok_s2 <= d_stream_ok;
        span_s2 <= d_depth * d_words;
        slot_offset_s2 <= d_slot_offset[TV_ACT_ADDR_W-1:0];
        step_bytes_s2 <= d_step_bytes;
        step_room_s2 <= d_step_room;
        conv_s2 <= d_is_conv;
        out_vector_s2 <= d_out_vector;
        weights_s2 <= d_is_conv || d_is_fc || d_is_gru;
        out_ly_s2 <= d_out_ly;
        out_lx_s2 <= d_out_lx;
        w_end_s2 <= {1'b0, d_w_offset} + {1'b0, d_w_bytes};
        p_end_s2 <= {1'b0, d_p_offset} + {5'd0, d_out_ch, 3'd0};
        dense_bytes_s2 <= {d_dense_words, 5'd0};
        w_bytes_s2 <= d_w_bytes;
      end
    end
  end

  // Capacity and offset rules
  wire [TV_SCHED_CAP_W-1:0] in_fill = in_ch_s2 * in_words_s2[6:0];
  wire [TV_SCHED_CAP_W-1:0] out_fill = out_ch_s2 * out_words_s2[6:0];
  wire [TV_SCHED_SUM_W-1:0] limit_wide = {1'b0, image_limit};
  wire [TV_SCHED_CAP_W-1:0] in_need = run_vector ? {{(TV_SCHED_CAP_W - GROUPS_W) {1'b0}}, in_groups_s2} :
      in_fill;
  wire [TV_SCHED_CAP_W-1:0] out_need = out_vector_s2 ?
      {{(TV_SCHED_CAP_W - GROUPS_W) {1'b0}}, out_groups_s2} : out_fill;
  wire [TV_FOOT_W-1:0] in_foot = run_buf ? foot1 : foot0;
  wire [TV_FOOT_W-1:0] out_foot = run_buf ? foot0 : foot1;
  wire in_fits = stream || ({{(TV_FOOT_W - TV_SCHED_CAP_W) {1'b0}}, in_need} <= in_foot);
  wire out_fits = stream || ({{(TV_FOOT_W - TV_SCHED_CAP_W) {1'b0}}, out_need} <= out_foot);
  wire p_fits = (p_end_s2 <= limit_wide);
  wire w_fits = !weights_s2 || (w_end_s2 <= limit_wide);
  wire dense8_s2;
  wire dense_fits = (kind_s2 != TV_KIND_FC) || dense8_s2 || ({1'b0, w_bytes_s2} >= dense_bytes_s2);

  // Ring rules of a streaming layer
  wire [TV_ACT_ADDR_W-1:0] ring_base_s2 = raw_s2[TV_LD_RING_BASE_LSB+:TV_ACT_ADDR_W];
  wire ring_buf_s2 = raw_s2[TV_LD_RING_BUF];
  wire [TV_RING_WORDS_W-1:0] words_s2 = raw_s2[TV_LD_RING_WORDS_LSB+:TV_RING_WORDS_W];
  wire [TV_ACT_ADDR_W-1:0] out_base_s2 = raw_s2[TV_LD_OUT_BASE_LSB+:TV_ACT_ADDR_W];
  wire out_buf_s2 = raw_s2[TV_LD_OUT_BUF];
  wire [TV_SCHED_OFFSET_W-1:0] ring_base_wide = {
    {(TV_SCHED_OFFSET_W - TV_ACT_ADDR_W) {1'b0}}, ring_base_s2
  };
  wire [TV_SCHED_OFFSET_W-1:0] out_base_wide = {
    {(TV_SCHED_OFFSET_W - TV_ACT_ADDR_W) {1'b0}}, out_base_s2
  };
  wire [TV_SCHED_OFFSET_W-1:0] ring_end = ring_base_wide + span_s2;
  wire [TV_SCHED_OFFSET_W-1:0] out_end = out_base_wide + {{(TV_SCHED_OFFSET_W - GROUPS_W) {1'b0}}, out_groups_s2};
  wire [TV_SCHED_OFFSET_W-1:0] ring_start_min = ring_buf_s2 ? run_end1 : run_end0;
  wire [TV_SCHED_OFFSET_W-1:0] out_start_min = out_buf_s2 ? run_end1 : run_end0;
  wire [TV_FOOT_W-1:0] ring_foot = ring_buf_s2 ? foot1 : foot0;
  wire [TV_FOOT_W-1:0] out_word_foot = out_buf_s2 ? foot1 : foot0;
  wire ring_fits = (ring_base_wide >= ring_start_min) && (ring_end <= ring_foot);
  wire step_fits = run_vector ? ({{(TV_RING_WORDS_W - GROUPS_W) {1'b0}}, in_groups_s2} <= step_room_s2) :
      ({{(TV_SCHED_OFFSET_W - TV_RING_WORDS_W - TV_OFFSET_W) {1'b0}}, step_room_s2, {TV_OFFSET_W{1'b0}}} >=
       step_bytes_s2);

  // Words of one input step. A legal step is at most 160 words, so W_step
  // keeps the low bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_SCHED_OFFSET_W-1:0] step_wide = {
    {TV_OFFSET_W{1'b0}}, step_bytes_s2[TV_SCHED_OFFSET_W-1:TV_OFFSET_W]
  } + {{(TV_SCHED_OFFSET_W - 1) {1'b0}}, |step_bytes_s2[TV_OFFSET_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TV_RING_WORDS_W-1:0] step_plane = step_wide[TV_RING_WORDS_W-1:0];
  wire [TV_RING_WORDS_W-1:0] step_vector = {{(TV_RING_WORDS_W - GROUPS_W) {1'b0}}, in_groups_s2};
  wire [TV_ACT_ADDR_W-1:0] ring_region = ring_buf_s2 ? region_base1 : region_base0;
  wire [TV_ACT_ADDR_W-1:0] ring_start = ring_region + ring_base_s2;
  wire [TV_ACT_ADDR_W-1:0] out_region = out_buf_s2 ? region_base1 : region_base0;
  wire out_word_fits = !last_s2 || ((out_base_wide >= out_start_min) && (out_end <= out_word_foot));
  wire ring_ok = !stream || (stream_ok_s2 && ring_fits && step_fits && out_word_fits);

  // INT8 dense and GRU rules
  wire gru_rules_ok;

  tv_sched_gru u_gru (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .valid       (valid_s1),
      .advance     (valid_s2 && !header_s2),
      .stream      (stream),
      .last        (last_s1),
      .kind        (d_kind),
      .clamp       (d_clamp),
      .w8          (d_w8),
      .pad_none    (d_pad_none),
      .in_ch       (d_in_ch),
      .out_ch      (d_out_ch),
      .w_offset_low(d_w_offset[4:0]),
      .p_offset    (d_p_offset),
      .ring_buf    (d_ring_buf),
      .run_ring_buf(run_ring_buf),
      .depth       (d_depth),
      .words       (d_words),
      .wp          (wp),
      .w_bytes_s2  (w_bytes_s2),
      .image_limit (image_limit),
      .ring_start  (ring_start),
      .after_gru   (after_gru),
      .dense8_s2   (dense8_s2),
      .rules_ok    (gru_rules_ok),
      .prev_word   (h_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_ok <= 1'b0;
      image_limit <= {TV_BYTES_W{1'b0}};
      foot0 <= {TV_FOOT_W{1'b0}};
      foot1 <= {TV_FOOT_W{1'b0}};
      stream <= 1'b0;
      warmup <= {TV_WARMUP_W{1'b0}};
      ring_depth <= {TV_RING_DEPTH_W{1'b0}};
      ring_words <= {TV_RING_WORDS_W{1'b0}};
      tpool_n <= {TV_TPOOL_N_W{1'b0}};
      ring_abs <= {TV_ACT_ADDR_W{1'b0}};
      span <= {TV_SCHED_OFFSET_W{1'b0}};
      slot_word <= {TV_ACT_ADDR_W{1'b0}};
      out_word <= {TV_ACT_ADDR_W{1'b0}};
      ring_bitmap <= 1'b0;
      step_words <= {TV_RING_WORDS_W{1'b0}};
      w8 <= 1'b0;
      first <= 1'b0;
      run_ring_buf <= 1'b0;
      run_first <= 1'b1;
      run_end0 <= {TV_SCHED_OFFSET_W{1'b0}};
      run_end1 <= {TV_SCHED_OFFSET_W{1'b0}};
      n_layers <= 6'd0;
      n_classes <= 5'd0;
      ly0 <= 2'd0;
      lx0 <= 2'd0;
      sub_rows <= 6'd0;
      pitch_log2 <= 3'd0;
      sub_words <= 6'd0;
      kind <= {TV_KIND_W{1'b0}};
      kh <= 3'd0;
      kw <= 3'd0;
      sy2 <= 1'b0;
      sx2 <= 1'b0;
      pad_y <= 3'd0;
      pad_x <= 3'd0;
      clamp <= 2'd0;
      relu6_max <= 8'd0;
      in_ch <= 9'd0;
      out_ch <= 9'd0;
      w_offset <= 16'd0;
      w_bytes <= 16'd0;
      p_offset <= 16'd0;
      in_buf <= 1'b0;
      in_ly <= 2'd0;
      in_lx <= 2'd0;
      out_ly <= 2'd0;
      out_lx <= 2'd0;
      in_plane_words <= 10'd0;
      out_plane_words <= 10'd0;
      in_vector <= 1'b0;
      out_vector <= 1'b0;
      last <= 1'b0;
      run_ly <= 2'd0;
      run_lx <= 2'd0;
      run_ch <= 9'd1;
      run_vector <= 1'b0;
      run_buf <= 1'b0;
    end else begin
      result_valid <= valid_s2;

      if (restart) begin
        run_ly <= ly0;
        run_lx <= lx0;
        run_ch <= 9'd1;
        run_vector <= 1'b0;
        run_buf <= 1'b0;
        run_ring_buf <= 1'b0;
        run_first <= 1'b1;
        run_end0 <= {TV_SCHED_OFFSET_W{1'b0}};
        run_end1 <= {TV_SCHED_OFFSET_W{1'b0}};
      end else if (valid_s2 && !header_s2) begin
        run_ly <= out_ly_s2;
        run_lx <= out_lx_s2;
        run_ch <= out_ch_s2;
        run_vector <= out_vector_s2;
        run_buf <= !run_buf;
        run_ring_buf <= ring_buf_s2;
        run_first <= 1'b0;
        if (ring_buf_s2) begin
          run_end1 <= ring_end;
        end else begin
          run_end0 <= ring_end;
        end
      end

      if (valid_s2 && header_s2) begin
        result_ok <= header_ok_s2 && size_ok_s2 && header_stream_ok_s2;
        image_limit <= raw_s2[TV_IMG_BYTES_LSB+:TV_BYTES_W] - 16'd8;
        foot0 <= raw_s2[TV_IMG_FOOT0_LSB+:TV_FOOT_W];
        foot1 <= raw_s2[TV_IMG_FOOT1_LSB+:TV_FOOT_W];
        stream <= raw_s2[TV_IMG_STREAM];
        warmup <= raw_s2[TV_IMG_WARMUP_LSB+:TV_WARMUP_W];
        n_layers <= raw_s2[TV_IMG_NLAYERS_LSB+:6];
        n_classes <= raw_s2[TV_IMG_NCLASSES_LSB+:5];
        ly0 <= raw_s2[TV_IMG_LY0_LSB+:2];
        lx0 <= raw_s2[TV_IMG_LX0_LSB+:2];
        sub_rows <= 6'd40 >> raw_s2[TV_IMG_LY0_LSB+:2];
        pitch_log2 <= 3'd6 - {1'b0, raw_s2[TV_IMG_LX0_LSB+:2]};
        case (header_level_s2)
          3'd0: sub_words <= 6'd40;
          3'd1: sub_words <= 6'd20;
          3'd2: sub_words <= 6'd10;
          3'd3: sub_words <= 6'd5;
          3'd4: sub_words <= 6'd3;
          3'd5: sub_words <= 6'd2;
          default: sub_words <= 6'd1;
        endcase
      end

      if (valid_s2 && !header_s2) begin
        result_ok <= fields_ok_s2 && in_fits && out_fits && p_fits && w_fits && dense_fits &&
            ring_ok && gru_rules_ok;
        w8 <= raw_s2[TV_LD_W8];
        kind <= kind_s2;
        kh <= raw_s2[TV_LD_KH_LSB+:TV_K_W];
        kw <= raw_s2[TV_LD_KW_LSB+:TV_K_W];
        sy2 <= raw_s2[TV_LD_SY2];
        sx2 <= raw_s2[TV_LD_SX2];
        pad_y <= raw_s2[TV_LD_PADY_LSB+:TV_PAD_W];
        pad_x <= raw_s2[TV_LD_PADX_LSB+:TV_PAD_W];
        clamp <= raw_s2[TV_LD_CLAMP_LSB+:2];
        relu6_max <= raw_s2[TV_LD_RELU6_LSB+:TV_ACT_W];
        in_ch <= in_ch_s2;
        out_ch <= out_ch_s2;
        w_offset <= raw_s2[TV_LD_WOFF_LSB+:TV_BYTES_W];
        w_bytes <= raw_s2[TV_LD_WBYTES_LSB+:TV_BYTES_W];
        p_offset <= raw_s2[TV_LD_POFF_LSB+:TV_BYTES_W];
        in_buf <= stream ? ring_buf_s2 : run_buf;
        in_ly <= run_ly;
        in_lx <= run_lx;
        out_ly <= out_ly_s2;
        out_lx <= out_lx_s2;
        in_plane_words <= in_words_s2;
        out_plane_words <= out_words_s2;
        in_vector <= run_vector;
        out_vector <= out_vector_s2;
        last <= last_s2;
        first <= run_first;
        ring_depth <= raw_s2[TV_LD_RING_DEPTH_LSB+:TV_RING_DEPTH_W];
        ring_words <= words_s2;
        tpool_n <= raw_s2[TV_LD_TPOOL_N_LSB+:TV_TPOOL_N_W];
        ring_abs <= ring_region + ring_base_s2;
        span <= span_s2;
        slot_word <= ring_start + slot_offset_s2;
        out_word <= out_region + out_base_s2;
        ring_bitmap <= stream && conv_s2 && raw_s2[TV_LD_RING_BITMAP];
        if (!stream) begin
          step_words <= {TV_RING_WORDS_W{1'b0}};
        end else begin
          step_words <= run_vector ? step_vector : step_plane;
        end
      end
    end
  end

endmodule
