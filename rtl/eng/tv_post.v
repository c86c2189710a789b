// Drain: bias, requantization, clamp, pooling reduction and writeback.
// A finished bank from tv_col is copied into one of two staging entries, then
// a dispatcher turns each entry into requantizer jobs: bias-only tile-channels
// for the pruned filters ahead of it, then the bank itself (two 32-lane parts
// for planes or one for a short streaming line, one reduced sum per channel
// for global pooling, four lanes per job for fully connected and time pooling
// groups, or one in the model's last layer, an FC group stopping at its last
// output). Results are packed into whole words and written from the
// layer's output base in tile-major, channel order. In a streaming layer a
// tile-channel is one line of R0 bytes, and tv_post_pack packs the lines back
// to back into the output slot.
// Once a channel's bias-only byte is known in a layer, its later bias-only
// tile-channels are single drain jobs that reuse the stored byte.
// A GRU step arrives as five banks. The state bank goes straight to the gate
// stage, and each gate bank is requantized four units per job, every unit
// with its own record, before the gate stage turns NX into the h' word.
// REQUANT_LANES sets the requantizer width. The product uses 32. Layout runs
// of tv_post alone may use 4, 8 or 16, and a plane tile-channel then takes
// 64 / REQUANT_LANES jobs.
module tv_post (
    clk,
    rst_n,
    sched_lcfg_valid,
    post_lcfg_ready,
    sched_lcfg_kind,
    sched_lcfg_clamp,
    sched_lcfg_relu6_max,
    sched_lcfg_out_ch,
    sched_lcfg_p_offset,
    sched_lcfg_in_buf,
    sched_lcfg_out_plane_words,
    sched_lcfg_sub_rows,
    sched_lcfg_pitch_log2,
    sched_lcfg_sub_words,
    sched_lcfg_out_vector,
    sched_lcfg_last,
    sched_lcfg_stream,
    sched_lcfg_out_base,
    sched_lcfg_out_bitmap,
    col_out_valid,
    post_in_ready,
    col_out_eop,
    col_out_oc,
    col_out_tile,
    col_out_empty,
    col_out_acc,
    post_slot_req,
    post_slot_addr,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata,
    post_wr_valid,
    post_wr_buf,
    post_wr_word,
    post_wr_data,
    post_tile_done,
    post_layer_done,
    post_logit_valid,
    post_logit_class,
    post_logit_value,
    post_logit_last,
    post_step_zero
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  parameter integer REQUANT_LANES = TV_POST_LANES;

  input wire clk;
  input wire rst_n;

  // Layer config
  input wire sched_lcfg_valid;
  output wire post_lcfg_ready;
  input wire [TV_KIND_W-1:0] sched_lcfg_kind;
  input wire [1:0] sched_lcfg_clamp;
  input wire [TV_ACT_W-1:0] sched_lcfg_relu6_max;
  input wire [TV_CH_W-1:0] sched_lcfg_out_ch;
  input wire [TV_BYTES_W-1:0] sched_lcfg_p_offset;
  input wire sched_lcfg_in_buf;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_out_plane_words;
  input wire [TV_SUBROWS_W-1:0] sched_lcfg_sub_rows;
  input wire [TV_PITCH_LOG2_W-1:0] sched_lcfg_pitch_log2;
  input wire [TV_SUBWORDS_W-1:0] sched_lcfg_sub_words;
  input wire sched_lcfg_out_vector;
  input wire sched_lcfg_last;
  input wire sched_lcfg_stream;
  input wire [TV_ACT_ADDR_W-1:0] sched_lcfg_out_base;
  input wire sched_lcfg_out_bitmap;

  // Finished banks from tv_col
  input wire col_out_valid;
  output wire post_in_ready;
  input wire col_out_eop;

  // Channel and tile follow from the order of the banks, so the tags are
  // only checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TV_CH_IDX_W-1:0] col_out_oc;
  input wire [TV_TILE_W-1:0] col_out_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TV_EMPTY_W-1:0] col_out_empty;
  input wire [TV_LANES*TV_ACC_W-1:0] col_out_acc;

  // Slot read port
  output wire post_slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] post_slot_addr;
  input wire dma_slot_gnt;
  input wire dma_slot_rvalid;
  input wire [255:0] dma_slot_rdata;

  // Writes to tv_act
  output wire post_wr_valid;
  output wire post_wr_buf;
  output wire [TV_ACT_ADDR_W-1:0] post_wr_word;
  output wire [TV_WORD_W-1:0] post_wr_data;
  output wire post_tile_done;
  output wire post_layer_done;

  // Logits to tv_det
  output wire post_logit_valid;
  output wire [TV_CLASS_W-1:0] post_logit_class;
  output wire [TV_ACT_W-1:0] post_logit_value;
  output wire post_logit_last;

  // Zero bits of the last streaming step, to tv_loop
  output wire [TV_CH_MAX-1:0] post_step_zero;

  localparam integer PART_W = REQUANT_LANES * TV_ACC_W;
  localparam integer PART_BYTES_W = REQUANT_LANES * 8;
  localparam integer BANK_W = TV_LANES * TV_ACC_W;

  // Requantizer jobs per plane tile-channel
  localparam integer PARTS = TV_LANES / REQUANT_LANES;
  localparam integer PART_SEL_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam integer PART_LAST = PARTS - 1;
  localparam integer LANES_LOG2 = $clog2(REQUANT_LANES);

  // First lane of a group's last four-lane job
  localparam integer QUAD_TOP = TV_LANES - TV_POST_GATE_UNITS;

  // Words of 64 channels in a vector
  localparam integer GROUP_W = TV_CH_IDX_W - TV_OFFSET_W;

  // Layer configs, current and next
  reg [1:0] cfg_valid;
  reg [TV_POST_CFG_W-1:0] cfg0;
  reg [TV_POST_CFG_W-1:0] cfg1;
  wire cfg_retire;
  wire cfg_take = sched_lcfg_valid && post_lcfg_ready;

  // Records are 8-byte aligned inside an image of at most 32 KB, so the
  // layer keeps the index of its first record
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] lcfg_p_offset = sched_lcfg_p_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  // Bytes used in the last word of every sub-plane (64 when it is full)
  wire [11:0] lcfg_sub_bytes = {6'd0, sched_lcfg_sub_rows} << sched_lcfg_pitch_log2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] lcfg_tail_bytes = lcfg_sub_bytes - {sched_lcfg_sub_words - 1'b1, 6'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // A streaming layer keeps R0 in the tail field, the bytes kept of each line
  wire [TV_POST_CTL_KEEP_W-1:0] lcfg_keep = sched_lcfg_stream ?
      {{(TV_POST_CTL_KEEP_W - TV_SUBROWS_W) {1'b0}}, sched_lcfg_sub_rows} : lcfg_tail_bytes[TV_POST_CTL_KEEP_W-1:0];
  wire lcfg_vector = sched_lcfg_out_vector || (sched_lcfg_kind == TV_KIND_TPOOL);

  // A streaming line needs only the parts that hold its R0 bytes
  wire [TV_OFFSET_W-1:0] lcfg_line_end = sched_lcfg_sub_rows - 1'b1;
  wire [TV_OFFSET_W-1:0] lcfg_part_last = sched_lcfg_stream ? (lcfg_line_end >> LANES_LOG2) :
      PART_LAST[TV_OFFSET_W-1:0];

  wire [TV_POST_CFG_W-1:0] cfg_in = {
    lcfg_part_last,
    sched_lcfg_out_bitmap,
    sched_lcfg_out_base,
    sched_lcfg_stream,
    sched_lcfg_sub_words,
    lcfg_keep,
    sched_lcfg_last,
    lcfg_vector,
    sched_lcfg_out_plane_words,
    sched_lcfg_in_buf,
    lcfg_p_offset[14:3],
    sched_lcfg_out_ch,
    sched_lcfg_relu6_max,
    sched_lcfg_clamp,
    sched_lcfg_kind
  };

  // tv_sched holds a config until tv_loop has it too, so we take each one
  // once and wait for the valid to drop before taking the next.
  reg config_taken;

  assign post_lcfg_ready = !cfg_valid[1] && !config_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_taken <= 1'b0;
    end else if (!sched_lcfg_valid) begin
      config_taken <= 1'b0;
    end else if (cfg_take) begin
      config_taken <= 1'b1;
    end
  end

  reg [              1:0] cfg_valid_next;
  reg [TV_POST_CFG_W-1:0] cfg0_next;
  reg [TV_POST_CFG_W-1:0] cfg1_next;

  always @(*) begin
    cfg_valid_next = cfg_valid;
    cfg0_next      = cfg0;
    cfg1_next      = cfg1;
    if (cfg_retire) begin
      cfg0_next      = cfg1;
      cfg_valid_next = {1'b0, cfg_valid[1]};
    end
    if (cfg_take) begin
      if (!cfg_valid_next[0]) begin
        cfg0_next         = cfg_in;
        cfg_valid_next[0] = 1'b1;
      end else begin
        cfg1_next         = cfg_in;
        cfg_valid_next[1] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid <= 2'b00;
      cfg0      <= {TV_POST_CFG_W{1'b0}};
      cfg1      <= {TV_POST_CFG_W{1'b0}};
    end else begin
      cfg_valid <= cfg_valid_next;
      cfg0      <= cfg0_next;
      cfg1      <= cfg1_next;
    end
  end

  // Current layer fields
  wire [TV_KIND_W-1:0] cur_kind = cfg0[TV_POST_CFG_KIND+:TV_KIND_W];
  wire [1:0] cur_clamp = cfg0[TV_POST_CFG_CLAMP+:2];
  wire [TV_ACT_W-1:0] cur_relu6_max = cfg0[TV_POST_CFG_RELU6+:TV_ACT_W];
  wire [TV_CH_W-1:0] cur_out_ch = cfg0[TV_POST_CFG_OUTCH+:TV_CH_W];
  wire [TV_POST_CFG_RECORD_W-1:0] cur_record_base = cfg0[TV_POST_CFG_RECORD+:TV_POST_CFG_RECORD_W];
  wire cur_in_buf = cfg0[TV_POST_CFG_INBUF];
  wire [TV_ACT_ADDR_W-1:0] cur_plane_words = cfg0[TV_POST_CFG_OPW+:TV_ACT_ADDR_W];
  wire cur_vector = cfg0[TV_POST_CFG_VECTOR];
  wire cur_last = cfg0[TV_POST_CFG_LAST];
  wire [TV_POST_CTL_KEEP_W-1:0] cur_tail_bytes = cfg0[TV_POST_CFG_TAIL+:TV_POST_CTL_KEEP_W];
  wire [TV_SUBWORDS_W-1:0] cur_sub_words = cfg0[TV_POST_CFG_SUBW+:TV_SUBWORDS_W];
  wire cur_stream = cfg0[TV_POST_CFG_STREAM];
  wire [TV_ACT_ADDR_W-1:0] cur_base = cfg0[TV_POST_CFG_BASE+:TV_ACT_ADDR_W];
  wire [TV_OFFSET_W-1:0] cur_part_last = cfg0[TV_POST_CFG_PART_LAST+:TV_OFFSET_W];
  wire cur_gap = (cur_kind == TV_KIND_GAPOOL);
  wire cur_fc = (cur_kind == TV_KIND_FC);
  wire cur_group = cur_fc || (cur_kind == TV_KIND_TPOOL);
  wire cur_gru = (cur_kind == TV_KIND_GRU);
  wire cur_plane = !cur_gap && !cur_group && !cur_gru;
  wire cur_line = cur_stream && cur_plane;
  wire cur_bitmap = cur_line && cfg0[TV_POST_CFG_BITMAP];
  wire [TV_CH_W-1:0] cur_out_last = cur_out_ch - 1'b1;

  wire [TV_POST_CFG_RECORD_W-1:0] next_record_base = cfg1[TV_POST_CFG_RECORD+:TV_POST_CFG_RECORD_W];
  wire [TV_CH_W-1:0] next_out_ch = cfg1[TV_POST_CFG_OUTCH+:TV_CH_W];
  wire [TV_TILE_W-1:0] cur_passes = cur_vector ? 10'd1 : cur_plane_words;

  // A GRU reads its four record blocks as one run of 4 H records
  wire next_gru = (cfg1[TV_POST_CFG_KIND+:TV_KIND_W] == TV_KIND_GRU);
  wire [TV_CH_W-1:0] cur_records = cur_gru ? {cur_out_ch[TV_CH_W-3:0], 2'b00} : cur_out_ch;
  wire [TV_CH_W-1:0] next_records = next_gru ? {next_out_ch[TV_CH_W-3:0], 2'b00} : next_out_ch;
  wire [TV_TILE_W-1:0] next_passes = cfg1[TV_POST_CFG_VECTOR] ? 10'd1 :
      cfg1[TV_POST_CFG_OPW+:TV_ACT_ADDR_W];

  // Parameter records
  wire rec_valid;
  wire [TV_BIAS_W-1:0] rec_bias;
  wire [TV_MULT_W-1:0] rec_mult;
  wire [TV_SHIFT_W-1:0] rec_shift;
  wire [TV_BIAS_W-1:0] rec_bias_next;
  wire rec_pop;
  wire [TV_POST_GATE_COUNT_W-1:0] gate_count;
  wire gate_rec_ready;
  wire [TV_POST_GATE_UNITS*TV_BIAS_W-1:0] gate_rec_bias;
  wire [TV_POST_GATE_UNITS*TV_MULT_W-1:0] gate_rec_mult;
  wire [TV_POST_GATE_UNITS*TV_SHIFT_W-1:0] gate_rec_shift;
  wire gate_pop;

  tv_post_param u_param (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_valid            (cfg_valid),
      .cfg0_record_base     (cur_record_base),
      .cfg0_out_ch          (cur_records),
      .cfg0_passes          (cur_passes),
      .cfg0_first_index_next(cfg0_next[TV_POST_CFG_RECORD+:2]),
      .cfg1_record_base     (next_record_base),
      .cfg1_out_ch          (next_records),
      .cfg1_passes          (next_passes),
      .cfg_retire           (cfg_retire),
      .post_slot_req        (post_slot_req),
      .post_slot_addr       (post_slot_addr),
      .dma_slot_gnt         (dma_slot_gnt),
      .dma_slot_rvalid      (dma_slot_rvalid),
      .dma_slot_rdata       (dma_slot_rdata),
      .rec_valid            (rec_valid),
      .rec_bias             (rec_bias),
      .rec_mult             (rec_mult),
      .rec_shift            (rec_shift),
      .rec_bias_next        (rec_bias_next),
      .rec_pop              (rec_pop),
      .gate_count           (gate_count),
      .gate_ready           (gate_rec_ready),
      .gate_bias            (gate_rec_bias),
      .gate_mult            (gate_rec_mult),
      .gate_shift           (gate_rec_shift),
      .gate_pop             (gate_pop)
  );

  // Staging entries
  wire [           1:0] stage_valid;
  wire                  stage_head;
  wire                  stage_tail;
  wire                  head_eop;
  wire [TV_EMPTY_W-1:0] head_empty;
  wire [    BANK_W-1:0] head_acc;

  wire                  copy = col_out_valid && post_in_ready;
  wire                  item_done;
  wire                  head_valid = stage_valid[stage_head];

  assign post_in_ready = !stage_valid[stage_tail];

  tv_post_stage u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .copy         (copy),
      .item_done    (item_done),
      .col_out_eop  (col_out_eop),
      .col_out_empty(col_out_empty),
      .col_out_acc  (col_out_acc),
      .stage_valid  (stage_valid),
      .stage_head   (stage_head),
      .stage_tail   (stage_tail),
      .head_eop     (head_eop),
      .head_empty   (head_empty),
      .head_acc     (head_acc)
  );

  // Lane sums for global pooling
  wire pool_enter;
  wire pool_pop;
  wire pool_room;
  wire pool_valid;
  wire pool_busy;
  wire [TV_ACC_W-1:0] pool_sum;

  tv_post_pool u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .pool_enter(pool_enter),
      .head_acc  (head_acc),
      .pool_pop  (pool_pop),
      .pool_room (pool_room),
      .pool_valid(pool_valid),
      .pool_busy (pool_busy),
      .pool_sum  (pool_sum)
  );

  // Dispatcher state
  reg item_started;
  reg [TV_EMPTY_W-1:0] bias_left;
  reg [5:0] sub;
  reg [TV_CH_W-1:0] chan;
  reg [TV_TILE_W-1:0] tile;
  reg [TV_SUBWORDS_W-1:0] sub_word;
  reg [TV_ACT_ADDR_W-1:0] plane_addr;
  reg [TV_POST_SLOT_BYTE_W-1:0] line_byte;
  reg [TV_BIAS_W-1:0] hold_bias;
  reg [TV_MULT_W-1:0] hold_mult;
  reg [TV_SHIFT_W-1:0] hold_shift;
  reg mark_split;
  reg step_settle;
  reg [TV_CH_MAX-1:0] bias_known;

  wire [TV_EMPTY_W-1:0] bias_now = item_started ? bias_left : head_empty;
  wire head_bias = (bias_now != {TV_EMPTY_W{1'b0}});
  wire head_real = !head_bias && !head_eop;

  // In a GAPOOL layer a bank leaves its entry for the adder tree at once,
  // and its job issues later from the sum queue. Bias-only channels and
  // markers at the head wait until every sum ahead of them has issued.
  wire pool_job = cur_gap && pool_valid;
  wire head_job = head_valid && !(cur_gap && (head_real || pool_busy));
  wire bias_phase = !pool_job && head_bias;
  wire is_mark = !pool_job && !head_bias && head_eop;
  wire is_real = !bias_phase && !is_mark;

  // A bias-only tile-channel whose byte is already stored is one drain job
  wire chan_known = bias_known[chan[TV_CH_IDX_W-1:0]];
  wire drain = cur_plane && bias_phase && chan_known;
  wire store = cur_plane && bias_phase && !chan_known;

  wire [TV_CH_W-1:0] fc_lane = {1'b0, chan[1:0], sub};
  wire fc_lane_used = (fc_lane < cur_out_ch);
  wire sub_first = (sub == 6'd0);

  // A group layer that is not the model's last takes four lanes per job
  // through the unit lanes, each with its own record. The last layer keeps
  // one lane per job, because tv_det takes one logit per cycle.
  wire cur_quad = cur_group && !cur_last;
  wire quad_real = cur_quad && is_real;
  wire [TV_CH_W-1:0] quad_left = cur_out_ch - fc_lane;
  wire quad_tail = fc_lane_used && (quad_left <= TV_POST_GATE_UNITS[TV_CH_W-1:0]);
  wire [TV_POST_GATE_COUNT_W-1:0] quad_count = !fc_lane_used ? {TV_POST_GATE_COUNT_W{1'b0}} :
      (quad_tail ? quad_left[TV_POST_GATE_COUNT_W-1:0] : TV_POST_GATE_UNITS[TV_POST_GATE_COUNT_W-1:0]);
  wire quad_records = quad_real && (quad_count != {TV_POST_GATE_COUNT_W{1'b0}});

  // An FC group ends at its last output lane. The word is written there, and
  // the keep count clears the unused bytes above it.
  wire [TV_OFFSET_W-1:0] group_top = cur_quad ? QUAD_TOP[TV_OFFSET_W-1:0] : {TV_OFFSET_W{1'b1}};
  wire group_end = (sub == group_top) ||
      (cur_fc && (cur_quad ? quad_tail : (fc_lane == cur_out_last)));

  // GRU passes and gate jobs
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_GRU_PASS_W-1:0] gru_pass;
  wire gru_real;
  wire gate_job_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire gru_state;
  wire gru_gate;
  wire gru_end;
  wire gate_last;
  wire gate_hold;
  wire gate_wr_valid;

  wire sub_last = cur_gru ? (gru_state || gate_last) : (cur_plane ? (sub == cur_part_last) :
      (cur_group ? group_end : 1'b1));
  wire need_record = !is_mark && !cur_gru && !cur_quad &&
      (cur_plane ? sub_first : (cur_group ? fc_lane_used : 1'b1));
  // A streaming plane layer's zero bits must hold until its done pulse, which
  // comes a cycle after the marker's last write, so the next layer's first
  // job waits one cycle after that marker.
  wire issue = (pool_job || head_job) && cfg_valid[0] && !step_settle && !(need_record && !rec_valid) &&
      !gate_hold && !((gru_gate || quad_records) && !gate_rec_ready);
  wire layer_end = cur_gru ? gru_end : (cur_vector || (tile == cur_plane_words - 1'b1));
  wire part_last = sub_last || drain;

  // The last line of a step writes its word even when the word is not
  // full. Only a last line that crossed into a new word leaves bytes in the
  // combiner, and then a marker with a bitmap word issues twice, first to
  // flush them and then for the bitmap word and the done pulses.
  wire [TV_OFFSET_W-1:0] step_fill = line_byte[TV_OFFSET_W-1:0];
  wire mark_spill = (step_fill != {TV_OFFSET_W{1'b0}}) && ({1'b0, step_fill} < cur_tail_bytes);
  wire mark_end = is_mark && layer_end;
  wire mark_first = mark_end && cur_bitmap && mark_spill && !mark_split;
  wire mark_done = issue && is_mark && !mark_first;
  wire line_last = cur_line && layer_end && (chan == cur_out_last);

  // The last word of a sub-plane keeps only its used bytes, so the tail
  // lanes, which see zero input but still get the bias, are written as 0.
  // A streaming line keeps its first R0 bytes for the same reason.
  wire sub_last_word = (sub_word == cur_sub_words - 1'b1);
  wire [TV_POST_CTL_KEEP_W-1:0] job_keep = (cur_line || (cur_plane && sub_last_word)) ?
      cur_tail_bytes : ((cur_fc && !cur_quad) ? {1'b0, sub} + 1'b1 :
      TV_WORD_BYTES[TV_POST_CTL_KEEP_W-1:0]);
  wire chan_done = issue && !is_mark && part_last;

  assign rec_pop = issue && need_record;
  assign gate_pop = issue && (gru_gate || quad_records);
  assign item_done = mark_done || (issue && is_real && sub_last && !cur_gap) || pool_enter;
  assign pool_enter = cur_gap && cfg_valid[0] && head_valid && head_real && pool_room;
  assign pool_pop = issue && pool_job;
  assign cfg_retire = mark_done && layer_end;

  // The bias lookahead further down reads the next part index, so the
  // register loads from the same wire
  wire [5:0] sub_step = (cur_gru || cur_quad) ? TV_POST_GATE_UNITS[5:0] : 6'd1;
  wire [5:0] sub_next = (issue && !is_mark) ? (part_last ? 6'd0 : sub + sub_step) : sub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_started <= 1'b0;
      bias_left    <= {TV_EMPTY_W{1'b0}};
      sub          <= 6'd0;
      chan         <= {TV_CH_W{1'b0}};
      tile         <= {TV_TILE_W{1'b0}};
      sub_word     <= {TV_SUBWORDS_W{1'b0}};
      plane_addr   <= {TV_ACT_ADDR_W{1'b0}};
      line_byte    <= {TV_POST_SLOT_BYTE_W{1'b0}};
      mark_split   <= 1'b0;
      step_settle  <= 1'b0;
    end else begin
      if (issue && !is_mark && !pool_job) begin
        item_started <= 1'b1;
        bias_left    <= (bias_phase && part_last) ? bias_now - 1'b1 : bias_now;
      end
      if (issue && is_mark) begin
        mark_split <= mark_first;
      end
      step_settle <= cfg_retire && cur_line;
      sub <= sub_next;
      if (chan_done) begin
        chan       <= chan + 1'b1;
        plane_addr <= plane_addr + cur_plane_words;
      end
      if (chan_done && cur_line) begin
        line_byte <= line_byte + {{(TV_POST_SLOT_BYTE_W - TV_POST_CTL_KEEP_W) {1'b0}},
            cur_tail_bytes};
      end
      if (mark_done) begin
        chan <= {TV_CH_W{1'b0}};
        if (layer_end) begin
          tile       <= {TV_TILE_W{1'b0}};
          sub_word   <= {TV_SUBWORDS_W{1'b0}};
          plane_addr <= {TV_ACT_ADDR_W{1'b0}};
          line_byte  <= {TV_POST_SLOT_BYTE_W{1'b0}};
        end else begin
          tile       <= tile + 1'b1;
          sub_word   <= sub_last_word ? {TV_SUBWORDS_W{1'b0}} : sub_word + 1'b1;
          plane_addr <= tile + 1'b1;
        end
      end
      if (item_done) begin
        item_started <= 1'b0;
      end
    end
  end

  // Known bits of the bias byte store, cleared for every layer. A bit is set
  // when its first job issues, because the byte reaches the store before any
  // later job leaves the requantizer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bias_known <= {TV_CH_MAX{1'b0}};
    end else if (cfg_retire) begin
      bias_known <= {TV_CH_MAX{1'b0}};
    end else if (issue && store && sub_first) begin
      bias_known[chan[TV_CH_IDX_W-1:0]] <= 1'b1;
    end
  end

  // Later parts of a plane tile-channel reuse the record of the first
  wire [TV_BIAS_W-1:0] hold_bias_next = rec_pop ? rec_bias : hold_bias;

  always @(posedge clk) begin
    hold_bias <= hold_bias_next;
    if (rec_pop) begin
      hold_mult  <= rec_mult;
      hold_shift <= rec_shift;
    end
  end

  // Job operands
  wire [PART_SEL_W-1:0] part = sub[PART_SEL_W-1:0];
  reg [PART_W-1:0] job_acc;

  always @(*) begin
    job_acc = {PART_W{1'b0}};
    if (!bias_phase) begin
      if (cur_plane) begin
        job_acc = head_acc[part*PART_W+:PART_W];
      end else if (cur_group) begin
        job_acc[0+:TV_ACC_W] = head_acc[sub*TV_ACC_W+:TV_ACC_W];
      end else begin
        job_acc[0+:TV_ACC_W] = pool_sum;
      end
    end
  end

  wire use_hold = cur_plane && !sub_first;
  wire [TV_MULT_W-1:0] job_mult = use_hold ? hold_mult : rec_mult;
  wire [TV_SHIFT_W-1:0] job_shift = use_hold ? hold_shift : rec_shift;

  // The requantizer adds the bias from its own registered copies, so it
  // takes the bias of the job one cycle ahead of the job itself.
  wire [TV_KIND_W-1:0] kind_next = cfg0_next[TV_POST_CFG_KIND+:TV_KIND_W];
  wire plane_next = (kind_next != TV_KIND_GAPOOL) && (kind_next != TV_KIND_FC) &&
      (kind_next != TV_KIND_TPOOL) && (kind_next != TV_KIND_GRU);
  wire use_hold_next = plane_next && (sub_next != 6'd0);
  wire [TV_BIAS_W-1:0] job_bias_next = use_hold_next ? hold_bias_next : rec_bias_next;

  // Job control
  wire [TV_CH_W-1:0] logit_index = cur_gap ? chan : fc_lane;
  wire job_logit = cur_last && !is_mark && (cur_gap || (cur_group && fc_lane_used));
  wire [1:0] job_kind = is_mark ? TV_POST_JOB_MARK :
      (cur_plane ? (part_last ? TV_POST_JOB_HI : TV_POST_JOB_LO) : TV_POST_JOB_BYTE);
  wire [5:0] job_pos = cur_gap ? chan[5:0] : sub;
  wire job_zero = cur_group && !cur_quad && !fc_lane_used;
  wire job_write = !is_mark && (cur_plane ? (part_last && !cur_line) :
      (cur_group ? group_end :
      ((chan[TV_OFFSET_W-1:0] == {TV_OFFSET_W{1'b1}}) || (chan == cur_out_last))));
  wire [TV_ACT_ADDR_W-1:0] job_offset = cur_line ?
      line_byte[TV_POST_SLOT_BYTE_W-1:TV_POST_SLOT_BYTE_W-TV_ACT_ADDR_W] :
      (cur_plane ? plane_addr : (cur_group ? {{(TV_ACT_ADDR_W - GROUP_W) {1'b0}}, chan[GROUP_W-1:0]} :
      {{(TV_ACT_ADDR_W - GROUP_W) {1'b0}}, chan[TV_CH_IDX_W-1:TV_OFFSET_W]}));
  wire [TV_ACT_ADDR_W-1:0] job_addr = cur_base + job_offset;

  wire [TV_POST_CTL_W-1:0] job_ctl;
  assign job_ctl[TV_POST_CTL_KIND+:2] = job_kind;
  assign job_ctl[TV_POST_CTL_POS+:6] = job_pos;
  assign job_ctl[TV_POST_CTL_ZERO] = job_zero;
  assign job_ctl[TV_POST_CTL_WRITE] = job_write;
  assign job_ctl[TV_POST_CTL_ADDR+:TV_ACT_ADDR_W] = job_addr;
  assign job_ctl[TV_POST_CTL_BUF] = !cur_in_buf;
  assign job_ctl[TV_POST_CTL_LOGIT] = job_logit;
  assign job_ctl[TV_POST_CTL_CLASS+:TV_CLASS_W] = logit_index[TV_CLASS_W-1:0];
  assign job_ctl[TV_POST_CTL_LOGIT_LAST] = (logit_index == cur_out_last);
  assign job_ctl[TV_POST_CTL_TILE_DONE] = is_mark && !mark_first && (!cur_gru || layer_end);
  assign job_ctl[TV_POST_CTL_LAYER_DONE] = mark_end && !mark_first;
  assign job_ctl[TV_POST_CTL_KEEP+:TV_POST_CTL_KEEP_W] = job_keep;
  assign job_ctl[TV_POST_CTL_LINE] = cur_line;
  assign job_ctl[TV_POST_CTL_START+:TV_OFFSET_W] = line_byte[TV_OFFSET_W-1:0];
  assign job_ctl[TV_POST_CTL_CHAN+:TV_CH_IDX_W] = chan[TV_CH_IDX_W-1:0];
  assign job_ctl[TV_POST_CTL_DRAIN] = drain;
  assign job_ctl[TV_POST_CTL_STORE] = store && sub_first;
  assign job_ctl[TV_POST_CTL_FLUSH] = is_mark ? (mark_end && !mark_split) : line_last;
  assign job_ctl[TV_POST_CTL_BITMAP] = mark_end && cur_bitmap && !mark_first;
  assign job_ctl[TV_POST_CTL_SEG_FIRST] = (tile == {TV_TILE_W{1'b0}});
  assign job_ctl[TV_POST_CTL_GATE] = 1'b0;
  assign job_ctl[TV_POST_CTL_PASS+:TV_GRU_PASS_W] = {TV_GRU_PASS_W{1'b0}};
  assign job_ctl[TV_POST_CTL_UNITS+:TV_POST_GATE_COUNT_W] = quad_count;
  assign job_ctl[TV_POST_CTL_GATE_LAST] = 1'b0;
  assign job_ctl[TV_POST_CTL_QUAD] = quad_real;

  wire                                     requant_valid;
  wire [                       PART_W-1:0] requant_acc;
  wire [                TV_POST_CTL_W-1:0] requant_ctl;
  wire [ TV_POST_GATE_UNITS*TV_BIAS_W-1:0] unit_bias_next;
  wire [ TV_POST_GATE_UNITS*TV_MULT_W-1:0] unit_mult;
  wire [TV_POST_GATE_UNITS*TV_SHIFT_W-1:0] unit_shift;

  tv_post_gate_job #(
      .LANES(REQUANT_LANES)
  ) u_gate_job (
      .clk           (clk),
      .rst_n         (rst_n),
      .cur_gru       (cur_gru),
      .cur_out_ch    (cur_out_ch),
      .cur_base      (cur_base),
      .cur_in_buf    (cur_in_buf),
      .is_real       (is_real),
      .is_mark       (is_mark),
      .quad_real     (quad_real),
      .quad_count    (quad_count),
      .issue         (issue),
      .mark_done     (mark_done),
      .sub           (sub),
      .head_acc      (head_acc),
      .gate_rec_bias (gate_rec_bias),
      .gate_rec_mult (gate_rec_mult),
      .gate_rec_shift(gate_rec_shift),
      .gate_wr_valid (gate_wr_valid),
      .job_acc       (job_acc),
      .job_bias_next (job_bias_next),
      .job_mult      (job_mult),
      .job_shift     (job_shift),
      .job_ctl       (job_ctl),
      .gru_pass      (gru_pass),
      .gru_real      (gru_real),
      .gru_state     (gru_state),
      .gru_gate      (gru_gate),
      .gru_end       (gru_end),
      .gate_last     (gate_last),
      .gate_count    (gate_count),
      .gate_hold     (gate_hold),
      .gate_job_s0   (gate_job_s0),
      .requant_valid (requant_valid),
      .requant_acc   (requant_acc),
      .requant_ctl   (requant_ctl),
      .unit_bias_next(unit_bias_next),
      .unit_mult     (unit_mult),
      .unit_shift    (unit_shift)
  );

  // Requantizer
  wire out_valid;
  wire [TV_POST_CTL_W-1:0] out_ctl;
  wire [PART_BYTES_W-1:0] out_bytes;
  wire [TV_POST_GATE_UNITS*TV_GATE_W-1:0] out_gate;

  tv_post_requant #(
      .LANES(REQUANT_LANES)
  ) u_requant (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (requant_valid),
      .in_acc           (requant_acc),
      .in_bias_next     (job_bias_next),
      .in_mult          (job_mult),
      .in_shift         (job_shift),
      .in_unit_bias_next(unit_bias_next),
      .in_unit_mult     (unit_mult),
      .in_unit_shift    (unit_shift),
      .in_clamp         (cur_clamp),
      .in_relu6_max     (cur_relu6_max),
      .in_ctl           (requant_ctl),
      .out_valid        (out_valid),
      .out_ctl          (out_ctl),
      .out_bytes        (out_bytes),
      .out_gate         (out_gate)
  );

  // Gate stage
  wire gate_wr_buf;
  wire [TV_ACT_ADDR_W-1:0] gate_wr_word;
  wire [TV_WORD_W-1:0] gate_wr_data;

  tv_post_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .state_load   (issue && gru_state),
      .state_acc    (head_acc),
      .out_valid    (out_valid),
      .out_ctl      (out_ctl),
      .out_gate     (out_gate),
      .gate_wr_valid(gate_wr_valid),
      .gate_wr_buf  (gate_wr_buf),
      .gate_wr_word (gate_wr_word),
      .gate_wr_data (gate_wr_data)
  );

  // Word assembly and writeback
  tv_post_pack #(
      .LANES(REQUANT_LANES)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_valid       (out_valid),
      .out_ctl         (out_ctl),
      .out_bytes       (out_bytes),
      .gate_wr_valid   (gate_wr_valid),
      .gate_wr_buf     (gate_wr_buf),
      .gate_wr_word    (gate_wr_word),
      .gate_wr_data    (gate_wr_data),
      .post_wr_valid   (post_wr_valid),
      .post_wr_buf     (post_wr_buf),
      .post_wr_word    (post_wr_word),
      .post_wr_data    (post_wr_data),
      .post_tile_done  (post_tile_done),
      .post_layer_done (post_layer_done),
      .post_logit_valid(post_logit_valid),
      .post_logit_class(post_logit_class),
      .post_logit_value(post_logit_value),
      .post_logit_last (post_logit_last),
      .post_step_zero  (post_step_zero)
  );

endmodule
