// A frame from tv_mel starts a hop, or counts as an overrun while a hop still
// runs. At the hop start we apply the due binds and run model 0 and model 1 in
// turn: check the header and every layer descriptor, copy the features into
// buffer 0, hand the layers to tv_loop and tv_post and ask tv_det for the
// decision. A layer is handed over once both units have taken the one before
// and tv_loop has found that layer's weight stream good. A stream error stops
// the model after the failing layer. A streaming model copies only the newest
// frame into its first ring and hands over only the layers whose input ring
// got a step (a last FC in every hop), from the stream state kept per
// position and layer. The read watermark follows the layer tv_loop is
// issuing, and the engine clock stays open for the whole hop.
module tv_sched (
    clk,
    rst_n,
    mel_frame_valid,
    mel_frame_hop,
    sched_frame_ack,
    sched_copy_hold,
    sched_ring_rd_valid,
    sched_ring_rd_chan,
    sched_ring_rd_band,
    mel_ring_rd_ready,
    mel_ring_rvalid,
    mel_ring_rdata,
    reg_bind_valid,
    reg_bind_model,
    reg_bind_slot,
    reg_bind_chan,
    reg_bind_at_hop,
    dma_slot_valid,
    sched_bound,
    sched_pending,
    sched_model_slot,
    sched_slot_busy,
    sched_busy,
    sched_hop_done,
    sched_hop_cycles,
    sched_err_overrun,
    sched_err_model,
    sched_err_bind,
    sched_err_stream,
    reg_slot_bytes,
    sched_slot_sel,
    sched_slot_req,
    sched_slot_addr,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata,
    sched_copy_wr_valid,
    sched_copy_wr_word,
    sched_copy_wr_data,
    sched_eng_clk_en,
    reg_zero_skip,
    sched_zero_skip,
    sched_lcfg_valid,
    loop_lcfg_ready,
    post_lcfg_ready,
    sched_lcfg_kind,
    sched_lcfg_kh,
    sched_lcfg_kw,
    sched_lcfg_sy2,
    sched_lcfg_sx2,
    sched_lcfg_pad_y,
    sched_lcfg_pad_x,
    sched_lcfg_clamp,
    sched_lcfg_relu6_max,
    sched_lcfg_in_ch,
    sched_lcfg_out_ch,
    sched_lcfg_w_offset,
    sched_lcfg_w_bytes,
    sched_lcfg_p_offset,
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
    sched_lcfg_out_vector,
    sched_lcfg_last,
    sched_lcfg_stream,
    sched_lcfg_in_base,
    sched_lcfg_out_base,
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
    sched_lcfg_out_bitmap,
    sched_lcfg_w8,
    sched_lcfg_h_base,
    sched_lcfg_h_live,
    sched_copy_zero,
    loop_layer_next,
    loop_stream_done,
    loop_stream_err,
    post_tile_done,
    post_layer_done,
    sched_rd_wm_tiles,
    sched_rd_wm_all,
    loop_mb_layer_next,
    sched_mb_wm_tiles,
    sched_mb_wm_all,
    sched_det_start,
    sched_det_model,
    sched_det_nclass,
    sched_det_hop,
    sched_det_clear,
    sched_det_warm,
    det_done
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  input wire clk;
  input wire rst_n;

  // Frames and feature rings
  input wire mel_frame_valid;
  input wire [TV_HOP_W-1:0] mel_frame_hop;
  output wire sched_frame_ack;
  output reg sched_copy_hold;
  output wire sched_ring_rd_valid;
  output wire sched_ring_rd_chan;
  output wire [TV_BAND_W-1:0] sched_ring_rd_band;
  input wire mel_ring_rd_ready;
  input wire mel_ring_rvalid;
  input wire [TV_WORD_W-1:0] mel_ring_rdata;

  // Binds and status
  input wire reg_bind_valid;
  input wire reg_bind_model;
  input wire [TV_SLOT_W-1:0] reg_bind_slot;
  input wire reg_bind_chan;
  input wire [TV_HOP_W-1:0] reg_bind_at_hop;
  input wire [TV_SLOTS-1:0] dma_slot_valid;
  output wire [TV_MODELS-1:0] sched_bound;
  output wire [TV_MODELS-1:0] sched_pending;
  output wire [2*TV_SLOT_W-1:0] sched_model_slot;
  output wire [TV_SLOTS-1:0] sched_slot_busy;
  output wire sched_busy;
  output wire sched_hop_done;
  output wire [31:0] sched_hop_cycles;
  output wire sched_err_overrun;
  output reg sched_err_model;
  output wire sched_err_bind;
  output reg sched_err_stream;
  input wire [TV_SLOTS*TV_BYTES_W-1:0] reg_slot_bytes;

  // Slot reads
  output wire [TV_SLOT_W-1:0] sched_slot_sel;
  output wire sched_slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] sched_slot_addr;
  input wire dma_slot_gnt;
  input wire dma_slot_rvalid;
  input wire [255:0] dma_slot_rdata;

  // Feature copy writes
  output wire sched_copy_wr_valid;
  output wire [TV_ACT_ADDR_W-1:0] sched_copy_wr_word;
  output wire [TV_WORD_W-1:0] sched_copy_wr_data;
  output wire sched_eng_clk_en;

  // Skipping enable, sampled at hop start
  input wire reg_zero_skip;
  output wire sched_zero_skip;

  // Layer configuration
  output wire sched_lcfg_valid;
  input wire loop_lcfg_ready;
  input wire post_lcfg_ready;
  output wire [TV_KIND_W-1:0] sched_lcfg_kind;
  output wire [TV_K_W-1:0] sched_lcfg_kh;
  output wire [TV_K_W-1:0] sched_lcfg_kw;
  output wire sched_lcfg_sy2;
  output wire sched_lcfg_sx2;
  output wire [TV_PAD_W-1:0] sched_lcfg_pad_y;
  output wire [TV_PAD_W-1:0] sched_lcfg_pad_x;
  output wire [1:0] sched_lcfg_clamp;
  output wire [TV_ACT_W-1:0] sched_lcfg_relu6_max;
  output wire [TV_CH_W-1:0] sched_lcfg_in_ch;
  output wire [TV_CH_W-1:0] sched_lcfg_out_ch;
  output wire [TV_BYTES_W-1:0] sched_lcfg_w_offset;
  output wire [TV_BYTES_W-1:0] sched_lcfg_w_bytes;
  output wire [TV_BYTES_W-1:0] sched_lcfg_p_offset;
  output wire sched_lcfg_in_buf;
  output wire [TV_LEVEL_W-1:0] sched_lcfg_in_ly;
  output wire [TV_LEVEL_W-1:0] sched_lcfg_in_lx;
  output wire [TV_LEVEL_W-1:0] sched_lcfg_out_ly;
  output wire [TV_LEVEL_W-1:0] sched_lcfg_out_lx;
  output wire [TV_SUBROWS_W-1:0] sched_lcfg_sub_rows;
  output wire [TV_PITCH_LOG2_W-1:0] sched_lcfg_pitch_log2;
  output wire [TV_SUBWORDS_W-1:0] sched_lcfg_sub_words;
  output wire [TV_ACT_ADDR_W-1:0] sched_lcfg_in_plane_words;
  output wire [TV_ACT_ADDR_W-1:0] sched_lcfg_out_plane_words;
  output wire sched_lcfg_in_vector;
  output wire sched_lcfg_out_vector;
  output wire sched_lcfg_last;
  output wire sched_lcfg_stream;
  output wire [TV_ACT_ADDR_W-1:0] sched_lcfg_in_base;
  output wire [TV_ACT_ADDR_W-1:0] sched_lcfg_out_base;
  output wire [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] sched_lcfg_tap_base;
  output wire [TV_STREAM_TAPS-1:0] sched_lcfg_tap_live;
  output wire [TV_RING_SLOT_W-1:0] sched_lcfg_ring_slot;
  output wire [TV_RING_DEPTH_W-1:0] sched_lcfg_ring_depth;
  output wire [TV_RING_WORDS_W-1:0] sched_lcfg_ring_words;
  output wire [TV_RING_DEPTH_W-1:0] sched_lcfg_ring_steps;
  output wire [TV_ACT_ADDR_W-1:0] sched_lcfg_ring_top;
  output wire [TV_TPOOL_N_W-1:0] sched_lcfg_tpool_n;
  output wire sched_lcfg_in_bitmap;
  output wire [TV_RING_WORDS_W-1:0] sched_lcfg_step_words;
  output wire sched_lcfg_first;
  output wire sched_lcfg_out_bitmap;
  output wire sched_lcfg_w8;
  output wire [TV_ACT_ADDR_W-1:0] sched_lcfg_h_base;
  output wire sched_lcfg_h_live;
  output wire sched_copy_zero;

  // Read watermark
  input wire loop_layer_next;
  input wire loop_stream_done;
  input wire loop_stream_err;
  input wire post_tile_done;
  input wire post_layer_done;
  output wire [TV_TILE_W-1:0] sched_rd_wm_tiles;
  output wire sched_rd_wm_all;

  // Builder watermark
  input wire loop_mb_layer_next;
  output wire [TV_TILE_W-1:0] sched_mb_wm_tiles;
  output wire sched_mb_wm_all;

  // Detection
  output wire sched_det_start;
  output wire sched_det_model;
  output wire [TV_CLASS_W:0] sched_det_nclass;
  output wire [TV_HOP_W-1:0] sched_det_hop;
  output wire [TV_MODELS-1:0] sched_det_clear;
  output wire sched_det_warm;
  input wire det_done;

  reg  [TV_SCHED_ST_W-1:0] state;
  reg                      model;
  reg  [              4:0] layer;
  reg  [              5:0] streams_seen;
  reg  [              5:0] streams_good;
  reg                      stream_failed;
  reg  [   TV_BYTES_W-1:0] slot_bytes;
  reg  [              5:0] handed;
  reg                      step_in;
  reg                      copy_started;
  reg  [TV_ACT_ADDR_W-1:0] region_base0;
  reg  [TV_ACT_ADDR_W-1:0] region_base1;

  // Hop events
  wire                     hop_start;
  wire                     overrun;
  wire                     completion;
  wire [              5:0] layers_done;

  // Binds
  wire                     bind_busy;
  wire                     bind_read;
  wire [    TV_SLOT_W-1:0] bind_slot;
  wire [    TV_MODELS-1:0] bound;
  wire [    TV_MODELS-1:0] bound_chan;
  wire [     TV_SLOTS-1:0] bind_slot_busy;
  wire [    TV_MODELS-1:0] stream_restart;
  wire [TV_ACT_ADDR_W-1:0] model_base0;
  wire [TV_ACT_ADDR_W-1:0] model_base1;
  wire                     word_arrives;
  wire                     model_error;
  reg  [    TV_SLOT_W-1:0] run_slot_sel;

  tv_sched_bind u_bind (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_bind_valid (reg_bind_valid),
      .reg_bind_model (reg_bind_model),
      .reg_bind_slot  (reg_bind_slot),
      .reg_bind_chan  (reg_bind_chan),
      .reg_bind_at_hop(reg_bind_at_hop),
      .dma_slot_valid (dma_slot_valid),
      .fetch_ok       (state == TV_SCHED_IDLE),
      .hop_start      (hop_start),
      .mel_frame_hop  (mel_frame_hop),
      .overrun        (overrun),
      .stream_error   (model_error),
      .error_model    (model),
      .busy           (bind_busy),
      .read_req       (bind_read),
      .read_slot      (bind_slot),
      .word_valid     (word_arrives && bind_busy),
      .word           (dma_slot_rdata),
      .bound          (bound),
      .bound_chan     (bound_chan),
      .model_slot     (sched_model_slot),
      .pending        (sched_pending),
      .slot_busy      (bind_slot_busy),
      .err_bind       (sched_err_bind),
      .det_clear      (sched_det_clear),
      .stream_restart (stream_restart),
      .region_model   (model),
      .region_base0   (model_base0),
      .region_base1   (model_base1)
  );

  assign sched_bound = bound;
  assign sched_slot_sel = bind_busy ? bind_slot : run_slot_sel;

  // Slots in use
  wire model_active = (state != TV_SCHED_IDLE) && (state != TV_SCHED_SELECT) &&
      (state != TV_SCHED_HOP_END) && (state != TV_SCHED_BIND);
  genvar s;
  generate
    for (s = 0; s < TV_SLOTS; s = s + 1) begin : g_slot_busy
      assign sched_slot_busy[s] = bind_slot_busy[s] || (model_active && (run_slot_sel == s));
    end
  endgenerate

  // Loaded size of the model's slot, registered well ahead of its header
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bytes <= {TV_BYTES_W{1'b0}};
    end else begin
      case (run_slot_sel)
        2'd1: slot_bytes <= reg_slot_bytes[TV_BYTES_W+:TV_BYTES_W];
        2'd2: slot_bytes <= reg_slot_bytes[2*TV_BYTES_W+:TV_BYTES_W];
        default: slot_bytes <= reg_slot_bytes[0+:TV_BYTES_W];
      endcase
    end
  end

  // Descriptor decoder
  reg read_issued;
  wire                     read_state = (state == TV_SCHED_HDR_READ) ||
      (state == TV_SCHED_CHK_READ) || (state == TV_SCHED_RUN_READ) ||
      (((state == TV_SCHED_IDLE) || (state == TV_SCHED_BIND)) && bind_read);
  assign word_arrives = read_state && read_issued && dma_slot_rvalid;
  wire result_valid;
  wire result_ok;
  wire [5:0] n_layers;
  wire [4:0] n_classes;
  wire [1:0] ly0;
  wire [1:0] lx0;
  wire stream;
  wire [TV_WARMUP_W-1:0] warmup;
  wire [TV_RING_DEPTH_W-1:0] ring_depth;
  wire [TV_RING_WORDS_W-1:0] ring_words;
  wire [TV_TPOOL_N_W-1:0] tpool_n;
  wire [TV_ACT_ADDR_W-1:0] ring_abs;
  wire [TV_SCHED_OFFSET_W-1:0] ring_span;
  wire [TV_ACT_ADDR_W-1:0] slot_word;
  wire [TV_ACT_ADDR_W-1:0] out_word;
  wire ring_bitmap;
  wire [TV_RING_WORDS_W-1:0] step_words;
  wire [TV_ACT_ADDR_W-1:0] prev_word;
  wire [TV_RING_SLOT_W-1:0] state_wp;
  wire desc_restart;
  wire last_layer = ({1'b0, layer} == n_layers - 1'b1);

  assign sched_slot_req = read_state && !read_issued;
  assign sched_slot_addr = ((state == TV_SCHED_HDR_READ) || bind_busy) ?
      TV_SCHED_HEADER_WORD : {5'd0, layer} + 10'd1;

  tv_sched_desc u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (desc_restart),
      .word_valid     (word_arrives),
      .word_header    (state == TV_SCHED_HDR_READ),
      .word_last      (last_layer),
      .word           (dma_slot_rdata),
      .loaded_bytes   (slot_bytes),
      .wp             (state_wp),
      .region_base0   (region_base0),
      .region_base1   (region_base1),
      .result_valid   (result_valid),
      .result_ok      (result_ok),
      .n_layers       (n_layers),
      .n_classes      (n_classes),
      .ly0            (ly0),
      .lx0            (lx0),
      .stream         (stream),
      .warmup         (warmup),
      .sub_rows       (sched_lcfg_sub_rows),
      .pitch_log2     (sched_lcfg_pitch_log2),
      .sub_words      (sched_lcfg_sub_words),
      .kind           (sched_lcfg_kind),
      .kh             (sched_lcfg_kh),
      .kw             (sched_lcfg_kw),
      .sy2            (sched_lcfg_sy2),
      .sx2            (sched_lcfg_sx2),
      .pad_y          (sched_lcfg_pad_y),
      .pad_x          (sched_lcfg_pad_x),
      .clamp          (sched_lcfg_clamp),
      .relu6_max      (sched_lcfg_relu6_max),
      .in_ch          (sched_lcfg_in_ch),
      .out_ch         (sched_lcfg_out_ch),
      .w_offset       (sched_lcfg_w_offset),
      .w_bytes        (sched_lcfg_w_bytes),
      .p_offset       (sched_lcfg_p_offset),
      .in_buf         (sched_lcfg_in_buf),
      .in_ly          (sched_lcfg_in_ly),
      .in_lx          (sched_lcfg_in_lx),
      .out_ly         (sched_lcfg_out_ly),
      .out_lx         (sched_lcfg_out_lx),
      .in_plane_words (sched_lcfg_in_plane_words),
      .out_plane_words(sched_lcfg_out_plane_words),
      .in_vector      (sched_lcfg_in_vector),
      .out_vector     (sched_lcfg_out_vector),
      .last           (sched_lcfg_last),
      .first          (sched_lcfg_first),
      .ring_depth     (ring_depth),
      .ring_words     (ring_words),
      .tpool_n        (tpool_n),
      .ring_abs       (ring_abs),
      .span           (ring_span),
      .slot_word      (slot_word),
      .out_word       (out_word),
      .ring_bitmap    (ring_bitmap),
      .step_words     (step_words),
      .w8             (sched_lcfg_w8),
      .h_word         (prev_word)
  );

  // Stream state
  wire drain_end;
  wire stream_start = (state == TV_SCHED_RUN_DERIVE) && result_valid && stream;
  wire slot_write = (state == TV_SCHED_CHK_CHECK) && result_valid && stream;
  wire hop_step = (state == TV_SCHED_DRAIN) && stream && drain_end;
  wire [TV_WARMUP_W-1:0] hop_count;
  wire [TV_ACT_ADDR_W-1:0] next_slot;
  wire next_bitmap;
  wire [TV_ACT_ADDR_W-1:0] next_prev;
  wire next_live;
  wire ring_done;
  wire ring_run;
  wire [TV_ACT_ADDR_W-1:0] ring_in_base;
  wire [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] ring_tap_base;
  wire [TV_STREAM_TAPS-1:0] ring_tap_live;
  wire [TV_RING_SLOT_W-1:0] ring_slot;
  wire [TV_RING_DEPTH_W-1:0] ring_steps;
  wire [TV_ACT_ADDR_W-1:0] ring_top;

  tv_sched_stream u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (stream_restart),
      .model      (model),
      .layer      (layer),
      .wp         (state_wp),
      .hop_count  (hop_count),
      .hop_step   (hop_step),
      .slot_write (slot_write),
      .slot_word  (slot_word),
      .slot_bitmap(ring_bitmap),
      .next_slot  (next_slot),
      .next_bitmap(next_bitmap),
      .slot_prev  (prev_word),
      .next_prev  (next_prev),
      .next_live  (next_live),
      .start      (stream_start),
      .take       (step_in),
      .every_hop  ((sched_lcfg_kind == TV_KIND_FC) && sched_lcfg_last),
      .sx2        (sched_lcfg_sx2),
      .kw         (sched_lcfg_kw),
      .depth      (ring_depth),
      .words      (ring_words),
      .ring_abs   (ring_abs),
      .span       (ring_span),
      .done       (ring_done),
      .run        (ring_run),
      .in_base    (ring_in_base),
      .tap_base   (ring_tap_base),
      .tap_live   (ring_tap_live),
      .ring_slot  (ring_slot),
      .ring_steps (ring_steps),
      .ring_top   (ring_top)
  );

  // Feature copy
  // A streaming copy waits for layer 0's check, which gives its ring slot
  wire header_good = (state == TV_SCHED_HDR_CHECK) && result_valid && result_ok;
  wire first_good = (state == TV_SCHED_CHK_CHECK) && result_valid && result_ok && (layer == 5'd0);
  wire copy_start = stream ? first_good : header_good;
  wire copy_rows_done;
  wire copy_busy;

  tv_sched_copy u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (copy_start),
      .stream       (stream),
      .bitmap       (ring_bitmap),
      .base         (stream ? slot_word : region_base0),
      .ly0          (ly0),
      .lx0          (lx0),
      .sub_rows     (sched_lcfg_sub_rows),
      .sub_words    (sched_lcfg_sub_words),
      .chan         (bound_chan[model]),
      .ring_rd_valid(sched_ring_rd_valid),
      .ring_rd_ready(mel_ring_rd_ready),
      .ring_rd_chan (sched_ring_rd_chan),
      .ring_rd_band (sched_ring_rd_band),
      .ring_rvalid  (mel_ring_rvalid),
      .ring_rdata   (mel_ring_rdata),
      .wr_valid     (sched_copy_wr_valid),
      .wr_word      (sched_copy_wr_word),
      .wr_data      (sched_copy_wr_data),
      .rows_done    (copy_rows_done),
      .busy         (copy_busy),
      .zero         (sched_copy_zero)
  );

  // Stream checks, one report per layer in layer order
  wire model_select = (state == TV_SCHED_SELECT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streams_seen  <= 6'd0;
      streams_good  <= 6'd0;
      stream_failed <= 1'b0;
    end else if (model_select) begin
      streams_seen  <= 6'd0;
      streams_good  <= 6'd0;
      stream_failed <= 1'b0;
    end else if (loop_stream_done) begin
      streams_seen <= streams_seen + 1'b1;
      if (loop_stream_err) begin
        stream_failed <= 1'b1;
      end else begin
        streams_good <= streams_good + 1'b1;
      end
    end
  end

  // Layer hand-off
  // Layer k is offered only when the streams of layers 0 to k-1 were all
  // good. After a failure the count stops, so the gate stays shut for the
  // rest of the model.
  reg  loop_taken;
  reg  post_taken;
  wire stream_clear = (streams_good >= handed);
  wire loop_ok = loop_taken || loop_lcfg_ready;
  wire post_ok = post_taken || post_lcfg_ready;
  wire hand_done = sched_lcfg_valid && loop_ok && post_ok;

  assign sched_lcfg_valid = (state == TV_SCHED_RUN_HAND) && stream_clear;

  // Hop, watermarks, skipping enable and decisions
  tv_sched_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .mel_frame_valid   (mel_frame_valid),
      .mel_frame_hop     (mel_frame_hop),
      .sched_frame_ack   (sched_frame_ack),
      .sched_err_overrun (sched_err_overrun),
      .hop_start         (hop_start),
      .hop_active        (sched_busy),
      .overrun           (overrun),
      .hop_end           (state == TV_SCHED_HOP_END),
      .completion        (completion),
      .sched_hop_done    (sched_hop_done),
      .sched_hop_cycles  (sched_hop_cycles),
      .sched_eng_clk_en  (sched_eng_clk_en),
      .reg_zero_skip     (reg_zero_skip),
      .sched_zero_skip   (sched_zero_skip),
      .model_select      (model_select),
      .stream            (stream),
      .copy_busy         (copy_busy),
      .loop_layer_next   (loop_layer_next),
      .post_tile_done    (post_tile_done),
      .post_layer_done   (post_layer_done),
      .layers_done       (layers_done),
      .sched_rd_wm_tiles (sched_rd_wm_tiles),
      .sched_rd_wm_all   (sched_rd_wm_all),
      .loop_mb_layer_next(loop_mb_layer_next),
      .sched_mb_wm_tiles (sched_mb_wm_tiles),
      .sched_mb_wm_all   (sched_mb_wm_all),
      .last_handed       (hand_done && sched_lcfg_last),
      .model             (model),
      .n_classes         (n_classes),
      .hop_count         (hop_count),
      .warmup            (warmup),
      .sched_det_start   (sched_det_start),
      .sched_det_model   (sched_det_model),
      .sched_det_nclass  (sched_det_nclass),
      .sched_det_hop     (sched_det_hop),
      .sched_det_warm    (sched_det_warm),
      .det_done          (det_done)
  );

  // Model sequencer
  wire later_bound = !model && bound[1];
  wire copy_owned = (state == TV_SCHED_CHK_READ) || (state == TV_SCHED_CHK_CHECK) ||
      (state == TV_SCHED_ABORT) || (state == TV_SCHED_RUN_READ) ||
      (state == TV_SCHED_RUN_DERIVE) || (state == TV_SCHED_RUN_RING) ||
      (state == TV_SCHED_RUN_HAND) || (state == TV_SCHED_DRAIN) || (state == TV_SCHED_STOP);
  assign model_error = sched_err_model || sched_err_stream;

  assign desc_restart = header_good ||
      ((state == TV_SCHED_CHK_CHECK) && result_valid && result_ok && last_layer);

  assign drain_end = (layers_done == handed) && (streams_seen == handed) && !copy_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TV_SCHED_IDLE;
      model <= 1'b0;
      layer <= 5'd0;
      handed <= 6'd0;
      step_in <= 1'b0;
      copy_started <= 1'b0;
      read_issued <= 1'b0;
      loop_taken <= 1'b0;
      post_taken <= 1'b0;
      run_slot_sel <= {TV_SLOT_W{1'b0}};
      sched_err_model <= 1'b0;
      sched_err_stream <= 1'b0;
      sched_copy_hold <= 1'b0;
      region_base0 <= {TV_ACT_ADDR_W{1'b0}};
      region_base1 <= {TV_ACT_ADDR_W{1'b0}};
    end else begin
      sched_err_model  <= 1'b0;
      sched_err_stream <= 1'b0;

      // Slot read in flight
      if (sched_slot_req && dma_slot_gnt) begin
        read_issued <= 1'b1;
      end else if (word_arrives) begin
        read_issued <= 1'b0;
      end

      // Copy hold ends once no further ring row will be read in this hop
      if (hop_start) begin
        sched_copy_hold <= 1'b1;
      end else if (((state == TV_SCHED_SELECT) && !bound[model] && !later_bound) ||
                   ((state == TV_SCHED_HDR_CHECK) && result_valid && !result_ok && !later_bound) ||
                   ((state == TV_SCHED_ABORT) && !copy_started && !later_bound) ||
                   (copy_owned && copy_started && copy_rows_done && !later_bound) ||
                   (state == TV_SCHED_HOP_END)) begin
        sched_copy_hold <= 1'b0;
      end

      if (copy_start) begin
        copy_started <= 1'b1;
      end

      case (state)
        TV_SCHED_IDLE: begin
          if (hop_start) begin
            model <= 1'b0;
            state <= bind_busy ? TV_SCHED_BIND : TV_SCHED_SELECT;
          end
        end

        // A header read for a pending bind finishes before the first model
        TV_SCHED_BIND: begin
          if (!bind_busy) begin
            model <= 1'b0;
            state <= TV_SCHED_SELECT;
          end
        end

        // Region bases follow the two bindings of this hop
        TV_SCHED_SELECT: begin
          handed <= 6'd0;
          step_in <= 1'b1;
          copy_started <= 1'b0;
          region_base0 <= model_base0;
          region_base1 <= model_base1;
          if (bound[model]) begin
            run_slot_sel <= sched_model_slot[model*TV_SLOT_W+:TV_SLOT_W];
            state <= TV_SCHED_HDR_READ;
          end else if (!model) begin
            model <= 1'b1;
          end else begin
            state <= TV_SCHED_HOP_END;
          end
        end

        TV_SCHED_HDR_READ: begin
          if (word_arrives) begin
            state <= TV_SCHED_HDR_CHECK;
          end
        end

        TV_SCHED_HDR_CHECK: begin
          if (result_valid) begin
            layer <= 5'd0;
            if (result_ok) begin
              state <= TV_SCHED_CHK_READ;
            end else begin
              sched_err_model <= 1'b1;
              state <= TV_SCHED_NEXT;
            end
          end
        end

        TV_SCHED_CHK_READ: begin
          if (word_arrives) begin
            state <= TV_SCHED_CHK_CHECK;
          end
        end

        TV_SCHED_CHK_CHECK: begin
          if (result_valid) begin
            if (!result_ok) begin
              state <= TV_SCHED_ABORT;
            end else if (last_layer) begin
              layer <= 5'd0;
              state <= TV_SCHED_RUN_READ;
            end else begin
              layer <= layer + 1'b1;
              state <= TV_SCHED_CHK_READ;
            end
          end
        end

        // A bad model still lets its copy finish, so the ring read order holds
        TV_SCHED_ABORT: begin
          if (!copy_busy) begin
            sched_err_model <= 1'b1;
            state <= TV_SCHED_NEXT;
          end
        end

        TV_SCHED_RUN_READ: begin
          if (word_arrives) begin
            state <= TV_SCHED_RUN_DERIVE;
          end
        end

        // The slot read of the next layer keeps valid low for a few cycles,
        // which both units need before they take another config
        TV_SCHED_RUN_DERIVE: begin
          if (result_valid) begin
            loop_taken <= 1'b0;
            post_taken <= 1'b0;
            state <= stream ? TV_SCHED_RUN_RING : TV_SCHED_RUN_HAND;
          end
        end

        // A streaming layer without a new step is skipped
        TV_SCHED_RUN_RING: begin
          if (ring_done) begin
            step_in <= ring_run;
            if (ring_run) begin
              state <= TV_SCHED_RUN_HAND;
            end else if (last_layer) begin
              state <= TV_SCHED_DRAIN;
            end else begin
              layer <= layer + 1'b1;
              state <= TV_SCHED_RUN_READ;
            end
          end
        end

        TV_SCHED_RUN_HAND: begin
          if (sched_lcfg_valid && loop_lcfg_ready) begin
            loop_taken <= 1'b1;
          end
          if (sched_lcfg_valid && post_lcfg_ready) begin
            post_taken <= 1'b1;
          end
          if (hand_done) begin
            handed <= handed + 1'b1;
            if (sched_lcfg_last) begin
              state <= TV_SCHED_DRAIN;
            end else begin
              layer <= layer + 1'b1;
              state <= TV_SCHED_RUN_READ;
            end
          end else if (stream_failed && !sched_lcfg_valid) begin
            state <= TV_SCHED_STOP;
          end
        end

        // The last layer's stream report must be in before the counts restart
        TV_SCHED_DRAIN: begin
          if (drain_end) begin
            state <= TV_SCHED_NEXT;
          end
        end

        // The failing layer is the model's last, so we wait for its drain as
        // after a last layer, then report the error
        TV_SCHED_STOP: begin
          if ((layers_done == handed) && !copy_busy) begin
            sched_err_stream <= 1'b1;
            state <= TV_SCHED_NEXT;
          end
        end

        TV_SCHED_NEXT: begin
          if (!model) begin
            model <= 1'b1;
            state <= TV_SCHED_SELECT;
          end else begin
            state <= TV_SCHED_HOP_END;
          end
        end

        TV_SCHED_HOP_END: begin
          if (completion) begin
            state <= TV_SCHED_IDLE;
          end
        end

        default: state <= TV_SCHED_IDLE;
      endcase
    end
  end

  // Layer configuration, ring fields only in a streaming model
  wire [TV_ACT_ADDR_W-1:0] full_in_base = sched_lcfg_in_buf ? region_base1 : region_base0;
  wire [TV_ACT_ADDR_W-1:0] full_out_base = sched_lcfg_in_buf ? region_base0 : region_base1;
  wire [TV_ACT_ADDR_W-1:0] stream_out_base = sched_lcfg_last ? out_word : next_slot;

  assign sched_lcfg_stream = stream;
  assign sched_lcfg_in_base = stream ? ring_in_base : full_in_base;
  assign sched_lcfg_out_base = stream ? stream_out_base : full_out_base;
  assign sched_lcfg_tap_base = stream ? ring_tap_base : {(TV_STREAM_TAPS * TV_ACT_ADDR_W) {1'b0}};
  assign sched_lcfg_tap_live = stream ? ring_tap_live : {TV_STREAM_TAPS{1'b0}};
  assign sched_lcfg_ring_slot = stream ? ring_slot : {TV_RING_SLOT_W{1'b0}};
  assign sched_lcfg_ring_depth = stream ? ring_depth : {TV_RING_DEPTH_W{1'b0}};
  assign sched_lcfg_ring_words = stream ? ring_words : {TV_RING_WORDS_W{1'b0}};
  assign sched_lcfg_ring_steps = stream ? ring_steps : {TV_RING_DEPTH_W{1'b0}};
  assign sched_lcfg_ring_top = stream ? ring_top : {TV_ACT_ADDR_W{1'b0}};
  assign sched_lcfg_tpool_n = stream ? tpool_n : {TV_TPOOL_N_W{1'b0}};
  assign sched_lcfg_in_bitmap = stream && ring_bitmap;
  assign sched_lcfg_step_words = stream ? step_words : {TV_RING_WORDS_W{1'b0}};
  assign sched_lcfg_out_bitmap = stream && !sched_lcfg_last && next_bitmap;

  // State of a GRU, the previous slot of its output ring
  wire gru = stream && (sched_lcfg_kind == TV_KIND_GRU);

  assign sched_lcfg_h_base = gru ? next_prev : {TV_ACT_ADDR_W{1'b0}};
  assign sched_lcfg_h_live = gru && next_live;

endmodule
