// Formal harness for slot protection across the tv_reg dispatcher and tv_sched
module tv_sched_slots_formal (
    clk,
    rst_n,
    push_valid,
    push_data,
    det_busy,
    load_finish,
    load_status,
    mel_frame_valid,
    mel_frame_hop,
    mel_ring_rd_ready,
    mel_ring_rvalid,
    mel_ring_rdata,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata,
    loop_lcfg_ready,
    post_lcfg_ready,
    loop_layer_next,
    loop_stream_done,
    loop_stream_err,
    slot_bytes,
    post_tile_done,
    post_layer_done,
    det_done
);

  `include "tv_defs.vh"
  `include "tv_reg_defs.vh"
  `include "tv_sched_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic push_valid;
  input logic [127:0] push_data;
  input logic det_busy;
  input logic load_finish;
  input logic [TV_ERR_W-1:0] load_status;
  input logic mel_frame_valid;
  input logic [TV_HOP_W-1:0] mel_frame_hop;
  input logic mel_ring_rd_ready;
  input logic mel_ring_rvalid;
  input logic [TV_WORD_W-1:0] mel_ring_rdata;
  input logic dma_slot_gnt;
  input logic dma_slot_rvalid;
  input logic [255:0] dma_slot_rdata;
  input logic loop_lcfg_ready;
  input logic post_lcfg_ready;
  input logic loop_layer_next;
  input logic loop_stream_done;
  input logic loop_stream_err;
  input logic [TV_SLOTS*TV_BYTES_W-1:0] slot_bytes;
  input logic post_tile_done;
  input logic post_layer_done;
  input logic det_done;

  // Dispatcher
  logic push_ready;
  logic [3:0] queue_level;
  logic desc_busy;
  logic reg_load_valid;
  logic [TV_SLOT_W-1:0] reg_load_slot;
  logic [TV_AXI_ADDR_W-1:0] reg_load_src;
  logic [TV_BYTES_W-1:0] reg_load_bytes;
  logic dma_load_done;
  logic [TV_ERR_W-1:0] dma_load_status;
  logic [TV_SLOTS-1:0] dma_slot_valid;
  logic reg_bind_valid;
  logic reg_bind_model;
  logic [TV_SLOT_W-1:0] reg_bind_slot;
  logic reg_bind_chan;
  logic [TV_HOP_W-1:0] reg_bind_at_hop;
  logic reg_thresh_valid;
  logic reg_thresh_model;
  logic [TV_CLASS_W-1:0] reg_thresh_class;
  logic [TV_SCORE_W-1:0] reg_thresh_on;
  logic [TV_SCORE_W-1:0] reg_thresh_off;
  logic [TV_REFR_W-1:0] reg_thresh_refr;
  logic done_valid;
  logic [3:0] done_status;
  logic done_irq;

  logic sched_frame_ack;
  logic sched_copy_hold;
  logic sched_ring_rd_valid;
  logic sched_ring_rd_chan;
  logic [TV_BAND_W-1:0] sched_ring_rd_band;
  logic [TV_MODELS-1:0] sched_bound;
  logic [TV_MODELS-1:0] sched_pending;
  logic [2*TV_SLOT_W-1:0] sched_model_slot;
  logic [TV_SLOTS-1:0] sched_slot_busy;
  logic sched_busy;
  logic sched_hop_done;
  logic [31:0] sched_hop_cycles;
  logic sched_err_overrun;
  logic sched_err_model;
  logic sched_err_bind;
  logic sched_err_stream;
  logic [TV_SLOT_W-1:0] sched_slot_sel;
  logic sched_slot_req;
  logic [TV_SLOT_ADDR_W-1:0] sched_slot_addr;
  logic sched_copy_wr_valid;
  logic [TV_ACT_ADDR_W-1:0] sched_copy_wr_word;
  logic [TV_WORD_W-1:0] sched_copy_wr_data;
  logic sched_eng_clk_en;
  logic sched_lcfg_valid;
  logic [TV_KIND_W-1:0] sched_lcfg_kind;
  logic [TV_K_W-1:0] sched_lcfg_kh;
  logic [TV_K_W-1:0] sched_lcfg_kw;
  logic sched_lcfg_sy2;
  logic sched_lcfg_sx2;
  logic [TV_PAD_W-1:0] sched_lcfg_pad_y;
  logic [TV_PAD_W-1:0] sched_lcfg_pad_x;
  logic [1:0] sched_lcfg_clamp;
  logic [TV_ACT_W-1:0] sched_lcfg_relu6_max;
  logic [TV_CH_W-1:0] sched_lcfg_in_ch;
  logic [TV_CH_W-1:0] sched_lcfg_out_ch;
  logic [TV_BYTES_W-1:0] sched_lcfg_w_offset;
  logic [TV_BYTES_W-1:0] sched_lcfg_w_bytes;
  logic [TV_BYTES_W-1:0] sched_lcfg_p_offset;
  logic sched_lcfg_in_buf;
  logic [TV_LEVEL_W-1:0] sched_lcfg_in_ly;
  logic [TV_LEVEL_W-1:0] sched_lcfg_in_lx;
  logic [TV_LEVEL_W-1:0] sched_lcfg_out_ly;
  logic [TV_LEVEL_W-1:0] sched_lcfg_out_lx;
  logic [TV_SUBROWS_W-1:0] sched_lcfg_sub_rows;
  logic [TV_PITCH_LOG2_W-1:0] sched_lcfg_pitch_log2;
  logic [TV_SUBWORDS_W-1:0] sched_lcfg_sub_words;
  logic [TV_ACT_ADDR_W-1:0] sched_lcfg_in_plane_words;
  logic [TV_ACT_ADDR_W-1:0] sched_lcfg_out_plane_words;
  logic sched_lcfg_in_vector;
  logic sched_lcfg_out_vector;
  logic sched_lcfg_last;
  logic [TV_TILE_W-1:0] sched_rd_wm_tiles;
  logic sched_rd_wm_all;
  logic sched_det_start;
  logic sched_det_model;
  logic [TV_CLASS_W:0] sched_det_nclass;
  logic [TV_HOP_W-1:0] sched_det_hop;
  logic [TV_MODELS-1:0] sched_det_clear;

  tv_reg_dispatch u_dispatch (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_data       (push_data),
      .queue_level     (queue_level),
      .busy            (desc_busy),
      .reg_load_valid  (reg_load_valid),
      .reg_load_slot   (reg_load_slot),
      .reg_load_src    (reg_load_src),
      .reg_load_bytes  (reg_load_bytes),
      .dma_load_done   (dma_load_done),
      .dma_load_status (dma_load_status),
      .dma_slot_valid  (dma_slot_valid),
      .sched_slot_busy (sched_slot_busy),
      .reg_bind_valid  (reg_bind_valid),
      .reg_bind_model  (reg_bind_model),
      .reg_bind_slot   (reg_bind_slot),
      .reg_bind_chan   (reg_bind_chan),
      .reg_bind_at_hop (reg_bind_at_hop),
      .sched_pending   (sched_pending),
      .reg_thresh_valid(reg_thresh_valid),
      .reg_thresh_model(reg_thresh_model),
      .reg_thresh_class(reg_thresh_class),
      .reg_thresh_on   (reg_thresh_on),
      .reg_thresh_off  (reg_thresh_off),
      .reg_thresh_refr (reg_thresh_refr),
      .det_busy        (det_busy),
      .done_valid      (done_valid),
      .done_status     (done_status),
      .done_irq        (done_irq)
  );

  tv_sched u_sched (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mel_frame_valid           (mel_frame_valid),
      .mel_frame_hop             (mel_frame_hop),
      .sched_frame_ack           (sched_frame_ack),
      .sched_copy_hold           (sched_copy_hold),
      .sched_ring_rd_valid       (sched_ring_rd_valid),
      .sched_ring_rd_chan        (sched_ring_rd_chan),
      .sched_ring_rd_band        (sched_ring_rd_band),
      .mel_ring_rd_ready         (mel_ring_rd_ready),
      .mel_ring_rvalid           (mel_ring_rvalid),
      .mel_ring_rdata            (mel_ring_rdata),
      .reg_bind_valid            (reg_bind_valid),
      .reg_bind_model            (reg_bind_model),
      .reg_bind_slot             (reg_bind_slot),
      .reg_bind_chan             (reg_bind_chan),
      .reg_bind_at_hop           (reg_bind_at_hop),
      .dma_slot_valid            (dma_slot_valid),
      .sched_bound               (sched_bound),
      .sched_pending             (sched_pending),
      .sched_model_slot          (sched_model_slot),
      .sched_slot_busy           (sched_slot_busy),
      .sched_busy                (sched_busy),
      .sched_hop_done            (sched_hop_done),
      .sched_hop_cycles          (sched_hop_cycles),
      .sched_err_overrun         (sched_err_overrun),
      .sched_err_model           (sched_err_model),
      .sched_err_bind            (sched_err_bind),
      .sched_err_stream          (sched_err_stream),
      .reg_slot_bytes            (slot_bytes),
      .sched_slot_sel            (sched_slot_sel),
      .sched_slot_req            (sched_slot_req),
      .sched_slot_addr           (sched_slot_addr),
      .dma_slot_gnt              (dma_slot_gnt),
      .dma_slot_rvalid           (dma_slot_rvalid),
      .dma_slot_rdata            (dma_slot_rdata),
      .sched_copy_wr_valid       (sched_copy_wr_valid),
      .sched_copy_wr_word        (sched_copy_wr_word),
      .sched_copy_wr_data        (sched_copy_wr_data),
      .sched_eng_clk_en          (sched_eng_clk_en),
      .reg_zero_skip             (1'b1),
      .sched_lcfg_valid          (sched_lcfg_valid),
      .loop_lcfg_ready           (loop_lcfg_ready),
      .post_lcfg_ready           (post_lcfg_ready),
      .sched_lcfg_kind           (sched_lcfg_kind),
      .sched_lcfg_kh             (sched_lcfg_kh),
      .sched_lcfg_kw             (sched_lcfg_kw),
      .sched_lcfg_sy2            (sched_lcfg_sy2),
      .sched_lcfg_sx2            (sched_lcfg_sx2),
      .sched_lcfg_pad_y          (sched_lcfg_pad_y),
      .sched_lcfg_pad_x          (sched_lcfg_pad_x),
      .sched_lcfg_clamp          (sched_lcfg_clamp),
      .sched_lcfg_relu6_max      (sched_lcfg_relu6_max),
      .sched_lcfg_in_ch          (sched_lcfg_in_ch),
      .sched_lcfg_out_ch         (sched_lcfg_out_ch),
      .sched_lcfg_w_offset       (sched_lcfg_w_offset),
      .sched_lcfg_w_bytes        (sched_lcfg_w_bytes),
      .sched_lcfg_p_offset       (sched_lcfg_p_offset),
      .sched_lcfg_in_buf         (sched_lcfg_in_buf),
      .sched_lcfg_in_ly          (sched_lcfg_in_ly),
      .sched_lcfg_in_lx          (sched_lcfg_in_lx),
      .sched_lcfg_out_ly         (sched_lcfg_out_ly),
      .sched_lcfg_out_lx         (sched_lcfg_out_lx),
      .sched_lcfg_sub_rows       (sched_lcfg_sub_rows),
      .sched_lcfg_pitch_log2     (sched_lcfg_pitch_log2),
      .sched_lcfg_sub_words      (sched_lcfg_sub_words),
      .sched_lcfg_in_plane_words (sched_lcfg_in_plane_words),
      .sched_lcfg_out_plane_words(sched_lcfg_out_plane_words),
      .sched_lcfg_in_vector      (sched_lcfg_in_vector),
      .sched_lcfg_out_vector     (sched_lcfg_out_vector),
      .sched_lcfg_last           (sched_lcfg_last),
      .loop_layer_next           (loop_layer_next),
      .loop_stream_done          (loop_stream_done),
      .loop_stream_err           (loop_stream_err),
      .post_tile_done            (post_tile_done),
      .post_layer_done           (post_layer_done),
      .sched_rd_wm_tiles         (sched_rd_wm_tiles),
      .sched_rd_wm_all           (sched_rd_wm_all),
      .loop_mb_layer_next        (1'b0),
      .sched_det_start           (sched_det_start),
      .sched_det_model           (sched_det_model),
      .sched_det_nclass          (sched_det_nclass),
      .sched_det_hop             (sched_det_hop),
      .sched_det_clear           (sched_det_clear),
      .det_done                  (det_done)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Loader: clears the slot flag at the request and sets it on a clean
  // completion, at any time after the request
  logic load_open;
  logic [TV_SLOT_W-1:0] load_slot;
  logic [TV_SLOTS-1:0] slot_valid;

  assign dma_load_done   = load_open && load_finish;
  assign dma_load_status = load_status;
  assign dma_slot_valid  = slot_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open  <= 1'b0;
      load_slot  <= 2'd0;
      slot_valid <= 3'd0;
    end else if (reg_load_valid) begin
      load_open <= 1'b1;
      load_slot <= reg_load_slot;
      slot_valid[reg_load_slot] <= 1'b0;
    end else if (dma_load_done) begin
      load_open <= 1'b0;
      if (load_status == TV_ERR_NONE) slot_valid[load_slot] <= 1'b1;
    end
  end

  // Slot users seen by the harness
  wire running = u_sched.model_active;
  wire run_model = u_sched.model;
  wire [TV_SLOT_W-1:0] bound_slot0 = sched_model_slot[1:0];
  wire [TV_SLOT_W-1:0] bound_slot1 = sched_model_slot[3:2];
  wire [TV_SLOT_W-1:0] pend_slot0 = u_sched.u_bind.pend_slot[0];
  wire [TV_SLOT_W-1:0] pend_slot1 = u_sched.u_bind.pend_slot[1];

  function automatic logic slot_used(input logic [TV_SLOT_W-1:0] slot);
    slot_used = (sched_bound[0] && bound_slot0 == slot) || (sched_bound[1] && bound_slot1 == slot) ||
        (sched_pending[0] && pend_slot0 == slot) || (sched_pending[1] && pend_slot1 == slot) ||
        (running && sched_slot_sel == slot);
  endfunction

  always @(posedge clk) begin
    if (started && rst_n) begin
      // No load is accepted into a bound, pending or running slot, and the
      // slot stays free of every user until the load completes
      assert (!reg_load_valid || !slot_used(reg_load_slot));
      assert (!(load_open && !dma_load_done) || !slot_used(load_slot));
      assert (!(load_open && sched_slot_req) || sched_slot_sel != load_slot);

      // At most one pending bind per model, unless firmware replaces it
      assert (!(reg_bind_valid && sched_pending[reg_bind_model]) || u_dispatch.bind_replace);

      // A running model reads the slot it is bound to
      assert (!running || (sched_bound[run_model] &&
          sched_slot_sel == (run_model ? bound_slot1 : bound_slot0)));
      assert (!running || sched_busy);

      // Header reads of pending binds run between hops only, and a hop start
      // that meets one waits for it with the hop open
      assert (!u_sched.bind_busy || (u_sched.state == TV_SCHED_IDLE) ||
          (u_sched.state == TV_SCHED_BIND));
      assert ((u_sched.state != TV_SCHED_BIND) || sched_busy);

      // Reachability of the cases above
      cover (reg_load_valid && sched_bound != 2'b00);
      cover (reg_bind_valid && sched_pending[reg_bind_model]);
      cover (running && load_open);

      // The loader model follows the dispatcher
      assert (load_open == (u_dispatch.state == TV_DSP_LOAD_WAIT));
    end
  end

endmodule
