// Tarvisio-KWS top level.
// The front end, control and detection run on clk. The engine datapath
// (tv_loop, tv_wdec, tv_act, tv_col, tv_post) runs on the gated clock that
// tv_sched opens at a hop start and closes after the last write.
module tv_top (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 completer
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,
    // AXI4 read manager
    output wire        arvalid,
    input  wire        arready,
    output wire [ 3:0] arid,
    output wire [31:0] araddr,
    output wire [ 7:0] arlen,
    output wire [ 2:0] arsize,
    output wire [ 1:0] arburst,
    output wire        arlock,
    output wire [ 3:0] arcache,
    output wire [ 2:0] arprot,
    input  wire        rvalid,
    output wire        rready,
    input  wire [ 3:0] rid,
    input  wire [63:0] rdata,
    input  wire [ 1:0] rresp,
    input  wire        rlast,
    // AXI4-Stream PCM subordinate
    input  wire        tvalid,
    output wire        tready,
    input  wire [31:0] tdata,
    // Interrupt
    output wire        irq
);

  `include "tv_defs.vh"

  // Engine clock
  wire                                    eclk;
  wire                                    sched_eng_clk_en;

  // Register outputs
  wire                                    reg_run;
  wire                                    reg_preemph_en;
  wire                                    reg_zero_skip;
  wire [                            15:0] reg_preemph_coef;
  wire [                            31:0] reg_mel_floor;
  wire [                            31:0] reg_mel_ctrl;
  wire [                            31:0] reg_mel_scale;
  wire                                    reg_mtab_wr;
  wire                                    reg_mtab_rd;
  wire [           TV_MEL_TAB_ADDR_W-1:0] reg_mtab_addr;
  wire [                            31:0] reg_mtab_wdata;
  wire [                            31:0] reg_det_cfg;
  wire                                    reg_load_valid;
  wire [                   TV_SLOT_W-1:0] reg_load_slot;
  wire [               TV_AXI_ADDR_W-1:0] reg_load_src;
  wire [                  TV_BYTES_W-1:0] reg_load_bytes;
  wire                                    reg_bind_valid;
  wire                                    reg_bind_model;
  wire [                   TV_SLOT_W-1:0] reg_bind_slot;
  wire                                    reg_bind_chan;
  wire [                    TV_HOP_W-1:0] reg_bind_at_hop;
  wire                                    reg_thresh_valid;
  wire                                    reg_thresh_model;
  wire [                  TV_CLASS_W-1:0] reg_thresh_class;
  wire [                  TV_SCORE_W-1:0] reg_thresh_on;
  wire [                  TV_SCORE_W-1:0] reg_thresh_off;
  wire [                   TV_REFR_W-1:0] reg_thresh_refr;
  wire                                    reg_evt_pop;

  // tv_dma
  wire                                    dma_load_done;
  wire [                    TV_ERR_W-1:0] dma_load_status;
  wire [                    TV_SLOTS-1:0] dma_slot_valid;
  wire [             TV_SLOT_READERS-1:0] dma_rd_gnt;
  wire [             TV_SLOT_READERS-1:0] dma_rd_rvalid;
  wire [              TV_SLOT_WORD_W-1:0] dma_rd_rdata;

  // tv_pcm to tv_fft
  wire                                    fft_in_ready;
  wire                                    pcm_frame_valid;
  wire                                    pcm_frame_first;
  wire                                    pcm_frame_last;
  wire [                 TV_FFT_IN_W-1:0] pcm_frame_re;
  wire [                 TV_FFT_IN_W-1:0] pcm_frame_im;
  wire [                    TV_EXP_W-1:0] pcm_frame_exp0;
  wire [                    TV_EXP_W-1:0] pcm_frame_exp1;

  // tv_fft to tv_mel
  wire                                    fft_bin_valid;
  wire                                    mel_bin_ready;
  wire [                    TV_BIN_W-1:0] fft_bin_index;
  wire                                    fft_bin_last;
  wire [                   TV_SPEC_W-1:0] fft_bin_re0;
  wire [                   TV_SPEC_W-1:0] fft_bin_im0;
  wire [                   TV_SPEC_W-1:0] fft_bin_re1;
  wire [                   TV_SPEC_W-1:0] fft_bin_im1;
  wire [                    TV_EXP_W-1:0] fft_bin_exp0;
  wire [                    TV_EXP_W-1:0] fft_bin_exp1;

  // tv_mel
  wire [                            31:0] mel_mtab_rdata;
  wire                                    mel_mtab_rvalid;
  wire                                    mel_frame_valid;
  wire [                    TV_HOP_W-1:0] mel_frame_hop;
  wire [                    TV_HOP_W-1:0] mel_hop;
  wire                                    mel_ring_rd_ready;
  wire                                    mel_ring_rvalid;
  wire [                   TV_WORD_W-1:0] mel_ring_rdata;

  // tv_sched
  wire                                    sched_frame_ack;
  wire                                    sched_copy_hold;
  wire                                    sched_ring_rd_valid;
  wire                                    sched_ring_rd_chan;
  wire [                   TV_BAND_W-1:0] sched_ring_rd_band;
  wire [                   TV_SLOT_W-1:0] sched_slot_sel;
  wire                                    sched_slot_req;
  wire [              TV_SLOT_ADDR_W-1:0] sched_slot_addr;
  wire [                   TV_MODELS-1:0] sched_bound;
  wire [                   TV_MODELS-1:0] sched_pending;
  wire [                 2*TV_SLOT_W-1:0] sched_model_slot;
  wire [                    TV_SLOTS-1:0] sched_slot_busy;
  wire                                    sched_busy;
  wire                                    sched_hop_done;
  wire [                            31:0] sched_hop_cycles;
  wire                                    sched_err_overrun;
  wire                                    sched_err_model;
  wire                                    sched_err_bind;
  wire                                    sched_err_stream;
  wire [         TV_SLOTS*TV_BYTES_W-1:0] reg_slot_bytes;
  wire                                    sched_copy_wr_valid;
  wire [               TV_ACT_ADDR_W-1:0] sched_copy_wr_word;
  wire [                   TV_WORD_W-1:0] sched_copy_wr_data;
  wire                                    sched_lcfg_valid;
  wire [                   TV_KIND_W-1:0] sched_lcfg_kind;
  wire [                      TV_K_W-1:0] sched_lcfg_kh;
  wire [                      TV_K_W-1:0] sched_lcfg_kw;
  wire                                    sched_lcfg_sy2;
  wire                                    sched_lcfg_sx2;
  wire [                    TV_PAD_W-1:0] sched_lcfg_pad_y;
  wire [                    TV_PAD_W-1:0] sched_lcfg_pad_x;
  wire [                             1:0] sched_lcfg_clamp;
  wire [                    TV_ACT_W-1:0] sched_lcfg_relu6_max;
  wire [                     TV_CH_W-1:0] sched_lcfg_in_ch;
  wire [                     TV_CH_W-1:0] sched_lcfg_out_ch;
  wire [                  TV_BYTES_W-1:0] sched_lcfg_w_offset;
  wire [                  TV_BYTES_W-1:0] sched_lcfg_w_bytes;
  wire [                  TV_BYTES_W-1:0] sched_lcfg_p_offset;
  wire                                    sched_lcfg_in_buf;
  wire [                  TV_LEVEL_W-1:0] sched_lcfg_in_ly;
  wire [                  TV_LEVEL_W-1:0] sched_lcfg_in_lx;
  wire [                  TV_LEVEL_W-1:0] sched_lcfg_out_ly;
  wire [                  TV_LEVEL_W-1:0] sched_lcfg_out_lx;
  wire [                TV_SUBROWS_W-1:0] sched_lcfg_sub_rows;
  wire [             TV_PITCH_LOG2_W-1:0] sched_lcfg_pitch_log2;
  wire [               TV_SUBWORDS_W-1:0] sched_lcfg_sub_words;
  wire [               TV_ACT_ADDR_W-1:0] sched_lcfg_in_plane_words;
  wire [               TV_ACT_ADDR_W-1:0] sched_lcfg_out_plane_words;
  wire                                    sched_lcfg_in_vector;
  wire                                    sched_lcfg_out_vector;
  wire                                    sched_lcfg_last;
  wire                                    sched_lcfg_stream;
  wire [               TV_ACT_ADDR_W-1:0] sched_lcfg_in_base;
  wire [               TV_ACT_ADDR_W-1:0] sched_lcfg_out_base;
  wire [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] sched_lcfg_tap_base;
  wire [              TV_STREAM_TAPS-1:0] sched_lcfg_tap_live;
  wire [              TV_RING_SLOT_W-1:0] sched_lcfg_ring_slot;
  wire [             TV_RING_DEPTH_W-1:0] sched_lcfg_ring_depth;
  wire [             TV_RING_WORDS_W-1:0] sched_lcfg_ring_words;
  wire [             TV_RING_DEPTH_W-1:0] sched_lcfg_ring_steps;
  wire [               TV_ACT_ADDR_W-1:0] sched_lcfg_ring_top;
  wire [                TV_TPOOL_N_W-1:0] sched_lcfg_tpool_n;
  wire                                    sched_lcfg_in_bitmap;
  wire [             TV_RING_WORDS_W-1:0] sched_lcfg_step_words;
  wire                                    sched_lcfg_first;
  wire                                    sched_lcfg_w8;
  wire [               TV_ACT_ADDR_W-1:0] sched_lcfg_h_base;
  wire                                    sched_lcfg_h_live;
  wire                                    sched_lcfg_out_bitmap;
  wire                                    sched_copy_zero;
  wire                                    sched_det_warm;
  wire [                   TV_TILE_W-1:0] sched_rd_wm_tiles;
  wire                                    sched_rd_wm_all;
  wire                                    sched_zero_skip;
  wire [                   TV_TILE_W-1:0] sched_mb_wm_tiles;
  wire                                    sched_mb_wm_all;
  wire                                    sched_det_start;
  wire                                    sched_det_model;
  wire [                    TV_CLASS_W:0] sched_det_nclass;
  wire [                    TV_HOP_W-1:0] sched_det_hop;
  wire [                   TV_MODELS-1:0] sched_det_clear;

  // tv_loop
  wire                                    loop_lcfg_ready;
  wire                                    loop_layer_next;
  wire                                    loop_stream_done;
  wire                                    loop_stream_err;
  wire                                    loop_pass_valid;
  wire [                   TV_KIND_W-1:0] loop_pass_kind;
  wire [                  TV_BYTES_W-1:0] loop_pass_w_offset;
  wire [                  TV_BYTES_W-1:0] loop_pass_w_bytes;
  wire [                   TV_TAPS_W-1:0] loop_pass_taps;
  wire [                     TV_CH_W-1:0] loop_pass_in_ch;
  wire [                     TV_CH_W-1:0] loop_pass_out_ch;
  wire                                    loop_term_ready;
  wire                                    loop_rd_valid;
  wire                                    loop_rd_buf;
  wire [               TV_ACT_ADDR_W-1:0] loop_rd_word;
  wire [                 TV_OFFSET_W-1:0] loop_rd_offset;
  wire [                    TV_LANES-1:0] loop_rd_mask;
  wire                                    loop_rd_bcast;
  wire [                    TV_TAG_W-1:0] loop_rd_tag;
  wire [          (1 << TV_CH_IDX_W)-1:0] loop_pass_dead;
  wire                                    loop_pass_first;
  wire                                    loop_pass_w8;
  wire [                  TV_GRU_H_W-1:0] loop_pass_h_ch;
  wire [                TV_GRU_H_MAX-1:0] loop_pass_dead_h;
  wire                                    loop_pass_late;
  wire                                    loop_mask_valid;
  wire                                    loop_mask_final;
  wire [                   TV_CH_MAX-1:0] loop_mask_dead;
  wire                                    loop_mb_layer_next;
  wire                                    loop_zf_buf;
  wire [               TV_ACT_ADDR_W-1:0] loop_zf_word;
  wire                                    loop_zb_valid;
  wire                                    loop_zb_buf;
  wire [               TV_ACT_ADDR_W-1:0] loop_zb_word;

  // tv_wdec
  wire                                    wdec_pass_ready;
  wire                                    wdec_slot_req;
  wire [              TV_SLOT_ADDR_W-1:0] wdec_slot_addr;
  wire                                    wdec_term_valid;
  wire                                    wdec_term_eop;
  wire                                    wdec_term_neg;
  wire [            TV_DIGIT_SHIFT_W-1:0] wdec_term_shift;
  wire                                    wdec_term_first;
  wire                                    wdec_term_last;
  wire [                 TV_CH_IDX_W-1:0] wdec_term_oc;
  wire [                 TV_CH_IDX_W-1:0] wdec_term_ic;
  wire [                   TV_TAPS_W-1:0] wdec_term_tap;
  wire [                  TV_EMPTY_W-1:0] wdec_term_empty;
  wire                                    wdec_term_dense;
  wire [                    TV_LANES-1:0] wdec_term_lane_nz;
  wire [                    TV_LANES-1:0] wdec_term_lane_neg;
  wire [    TV_LANES*TV_LANE_SHIFT_W-1:0] wdec_term_lane_shift;
  // The stream check reaches tv_loop on a port of its own, ahead of the
  // end-of-pass token that carries the same flag
  wire                                    unused_wdec_term_err;
  wire                                    wdec_check_valid;
  wire                                    wdec_check_err;
  wire                                    wdec_term_h;
  wire                                    wdec_drop_valid;
  wire [             TV_DROP_COUNT_W-1:0] wdec_drop_count;

  // tv_act
  wire                                    act_rd_ready;
  wire                                    act_out_valid;
  wire [                   TV_WORD_W-1:0] act_out_data;
  wire [                    TV_TAG_W-1:0] act_out_tag;
  wire [            TV_ACT_ZF_WINDOW-1:0] act_zf_flags;
  wire                                    act_zb_ready;
  wire                                    act_zb_valid;
  wire [               TV_WORD_BYTES-1:0] act_zb_zero;
  wire [                   TV_CH_MAX-1:0] act_zb_bits;

  // tv_col
  wire                                    col_stall;
  wire                                    col_retire;
  wire                                    col_out_valid;
  wire                                    col_out_eop;
  wire [                 TV_CH_IDX_W-1:0] col_out_oc;
  wire [                   TV_TILE_W-1:0] col_out_tile;
  wire [                  TV_EMPTY_W-1:0] col_out_empty;
  wire [           TV_LANES*TV_ACC_W-1:0] col_out_acc;

  // tv_post
  wire                                    post_lcfg_ready;
  wire                                    post_in_ready;
  wire                                    post_slot_req;
  wire [              TV_SLOT_ADDR_W-1:0] post_slot_addr;
  wire                                    post_wr_valid;
  wire                                    post_wr_buf;
  wire [               TV_ACT_ADDR_W-1:0] post_wr_word;
  wire [                   TV_WORD_W-1:0] post_wr_data;
  wire                                    post_tile_done;
  wire                                    post_layer_done;
  wire [                   TV_CH_MAX-1:0] post_step_zero;
  wire                                    post_logit_valid;
  wire [                  TV_CLASS_W-1:0] post_logit_class;
  wire [                    TV_ACT_W-1:0] post_logit_value;
  wire                                    post_logit_last;

  // tv_det
  wire                                    det_busy;
  wire                                    det_done;
  wire                                    det_evt_push;
  wire                                    det_err_ovf;
  wire [            TV_EVENT_COUNT_W-1:0] det_evt_count;
  wire [                    TV_HOP_W-1:0] det_evt_hop;
  wire                                    det_evt_model;
  wire [                  TV_CLASS_W-1:0] det_evt_class;
  wire [                  TV_SCORE_W-1:0] det_evt_score;

  // Control

  tv_reg u_reg (
      .clk              (clk),
      .rst_n            (rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .reg_run          (reg_run),
      .reg_preemph_en   (reg_preemph_en),
      .reg_zero_skip    (reg_zero_skip),
      .reg_preemph_coef (reg_preemph_coef),
      .reg_mel_floor    (reg_mel_floor),
      .reg_mel_ctrl     (reg_mel_ctrl),
      .reg_mel_scale    (reg_mel_scale),
      .reg_mtab_wr      (reg_mtab_wr),
      .reg_mtab_rd      (reg_mtab_rd),
      .reg_mtab_addr    (reg_mtab_addr),
      .reg_mtab_wdata   (reg_mtab_wdata),
      .mel_mtab_rdata   (mel_mtab_rdata),
      .mel_mtab_rvalid  (mel_mtab_rvalid),
      .reg_det_cfg      (reg_det_cfg),
      .mel_hop          (mel_hop),
      .reg_load_valid   (reg_load_valid),
      .reg_load_slot    (reg_load_slot),
      .reg_load_src     (reg_load_src),
      .reg_load_bytes   (reg_load_bytes),
      .dma_load_done    (dma_load_done),
      .dma_load_status  (dma_load_status),
      .dma_slot_valid   (dma_slot_valid),
      .reg_slot_bytes   (reg_slot_bytes),
      .reg_bind_valid   (reg_bind_valid),
      .reg_bind_model   (reg_bind_model),
      .reg_bind_slot    (reg_bind_slot),
      .reg_bind_chan    (reg_bind_chan),
      .reg_bind_at_hop  (reg_bind_at_hop),
      .sched_bound      (sched_bound),
      .sched_pending    (sched_pending),
      .sched_model_slot (sched_model_slot),
      .sched_slot_busy  (sched_slot_busy),
      .sched_busy       (sched_busy),
      .sched_hop_done   (sched_hop_done),
      .sched_hop_cycles (sched_hop_cycles),
      .sched_err_overrun(sched_err_overrun),
      .sched_err_model  (sched_err_model),
      .sched_err_bind   (sched_err_bind),
      .sched_err_stream (sched_err_stream),
      .col_retire       (col_retire),
      .wdec_drop_valid  (wdec_drop_valid),
      .wdec_drop_count  (wdec_drop_count),
      .reg_thresh_valid (reg_thresh_valid),
      .reg_thresh_model (reg_thresh_model),
      .reg_thresh_class (reg_thresh_class),
      .reg_thresh_on    (reg_thresh_on),
      .reg_thresh_off   (reg_thresh_off),
      .reg_thresh_refr  (reg_thresh_refr),
      .det_busy         (det_busy),
      .reg_evt_pop      (reg_evt_pop),
      .det_evt_push     (det_evt_push),
      .det_err_ovf      (det_err_ovf),
      .det_evt_count    (det_evt_count),
      .det_evt_hop      (det_evt_hop),
      .det_evt_model    (det_evt_model),
      .det_evt_class    (det_evt_class),
      .det_evt_score    (det_evt_score)
  );

  tv_dma u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .arvalid        (arvalid),
      .arready        (arready),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .arsize         (arsize),
      .arburst        (arburst),
      .arlock         (arlock),
      .arcache        (arcache),
      .arprot         (arprot),
      .rvalid         (rvalid),
      .rready         (rready),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .reg_load_valid (reg_load_valid),
      .reg_load_slot  (reg_load_slot),
      .reg_load_src   (reg_load_src),
      .reg_load_bytes (reg_load_bytes),
      .dma_load_done  (dma_load_done),
      .dma_load_status(dma_load_status),
      .dma_slot_valid (dma_slot_valid),
      .sched_slot_sel (sched_slot_sel),
      .rd_req         ({post_slot_req, wdec_slot_req, sched_slot_req}),
      .rd_addr        ({post_slot_addr, wdec_slot_addr, sched_slot_addr}),
      .dma_rd_gnt     (dma_rd_gnt),
      .dma_rd_rvalid  (dma_rd_rvalid),
      .dma_rd_rdata   (dma_rd_rdata)
  );

  // Front end

  tv_pcm u_pcm (
      .clk             (clk),
      .rst_n           (rst_n),
      .tvalid          (tvalid),
      .tready          (tready),
      .tdata           (tdata),
      .reg_run         (reg_run),
      .reg_preemph_en  (reg_preemph_en),
      .reg_preemph_coef(reg_preemph_coef),
      .fft_in_ready    (fft_in_ready),
      .pcm_frame_valid (pcm_frame_valid),
      .pcm_frame_first (pcm_frame_first),
      .pcm_frame_last  (pcm_frame_last),
      .pcm_frame_re    (pcm_frame_re),
      .pcm_frame_im    (pcm_frame_im),
      .pcm_frame_exp0  (pcm_frame_exp0),
      .pcm_frame_exp1  (pcm_frame_exp1)
  );

  tv_fft u_fft (
      .clk            (clk),
      .rst_n          (rst_n),
      .fft_in_ready   (fft_in_ready),
      .pcm_frame_valid(pcm_frame_valid),
      .pcm_frame_first(pcm_frame_first),
      .pcm_frame_last (pcm_frame_last),
      .pcm_frame_re   (pcm_frame_re),
      .pcm_frame_im   (pcm_frame_im),
      .pcm_frame_exp0 (pcm_frame_exp0),
      .pcm_frame_exp1 (pcm_frame_exp1),
      .fft_bin_valid  (fft_bin_valid),
      .mel_bin_ready  (mel_bin_ready),
      .fft_bin_index  (fft_bin_index),
      .fft_bin_last   (fft_bin_last),
      .fft_bin_re0    (fft_bin_re0),
      .fft_bin_im0    (fft_bin_im0),
      .fft_bin_re1    (fft_bin_re1),
      .fft_bin_im1    (fft_bin_im1),
      .fft_bin_exp0   (fft_bin_exp0),
      .fft_bin_exp1   (fft_bin_exp1)
  );

  tv_mel u_mel (
      .clk                (clk),
      .rst_n              (rst_n),
      .fft_bin_valid      (fft_bin_valid),
      .mel_bin_ready      (mel_bin_ready),
      .fft_bin_index      (fft_bin_index),
      .fft_bin_last       (fft_bin_last),
      .fft_bin_re0        (fft_bin_re0),
      .fft_bin_im0        (fft_bin_im0),
      .fft_bin_re1        (fft_bin_re1),
      .fft_bin_im1        (fft_bin_im1),
      .fft_bin_exp0       (fft_bin_exp0),
      .fft_bin_exp1       (fft_bin_exp1),
      .reg_run            (reg_run),
      .reg_mel_floor      (reg_mel_floor),
      .reg_mel_ctrl       (reg_mel_ctrl),
      .reg_mel_scale      (reg_mel_scale),
      .reg_mtab_wr        (reg_mtab_wr),
      .reg_mtab_rd        (reg_mtab_rd),
      .reg_mtab_addr      (reg_mtab_addr),
      .reg_mtab_wdata     (reg_mtab_wdata),
      .mel_mtab_rdata     (mel_mtab_rdata),
      .mel_mtab_rvalid    (mel_mtab_rvalid),
      .mel_frame_valid    (mel_frame_valid),
      .mel_frame_hop      (mel_frame_hop),
      .mel_hop            (mel_hop),
      .sched_frame_ack    (sched_frame_ack),
      .sched_copy_hold    (sched_copy_hold),
      .sched_ring_rd_valid(sched_ring_rd_valid),
      .sched_ring_rd_chan (sched_ring_rd_chan),
      .sched_ring_rd_band (sched_ring_rd_band),
      .mel_ring_rd_ready  (mel_ring_rd_ready),
      .mel_ring_rvalid    (mel_ring_rvalid),
      .mel_ring_rdata     (mel_ring_rdata)
  );

  // Engine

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
      .reg_slot_bytes            (reg_slot_bytes),
      .sched_slot_sel            (sched_slot_sel),
      .sched_slot_req            (sched_slot_req),
      .sched_slot_addr           (sched_slot_addr),
      .dma_slot_gnt              (dma_rd_gnt[TV_SLOT_RD_SCHED]),
      .dma_slot_rvalid           (dma_rd_rvalid[TV_SLOT_RD_SCHED]),
      .dma_slot_rdata            (dma_rd_rdata),
      .sched_copy_wr_valid       (sched_copy_wr_valid),
      .sched_copy_wr_word        (sched_copy_wr_word),
      .sched_copy_wr_data        (sched_copy_wr_data),
      .sched_eng_clk_en          (sched_eng_clk_en),
      .reg_zero_skip             (reg_zero_skip),
      .sched_zero_skip           (sched_zero_skip),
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
      .sched_lcfg_stream         (sched_lcfg_stream),
      .sched_lcfg_in_base        (sched_lcfg_in_base),
      .sched_lcfg_out_base       (sched_lcfg_out_base),
      .sched_lcfg_tap_base       (sched_lcfg_tap_base),
      .sched_lcfg_tap_live       (sched_lcfg_tap_live),
      .sched_lcfg_ring_slot      (sched_lcfg_ring_slot),
      .sched_lcfg_ring_depth     (sched_lcfg_ring_depth),
      .sched_lcfg_ring_words     (sched_lcfg_ring_words),
      .sched_lcfg_ring_steps     (sched_lcfg_ring_steps),
      .sched_lcfg_ring_top       (sched_lcfg_ring_top),
      .sched_lcfg_tpool_n        (sched_lcfg_tpool_n),
      .sched_lcfg_in_bitmap      (sched_lcfg_in_bitmap),
      .sched_lcfg_step_words     (sched_lcfg_step_words),
      .sched_lcfg_first          (sched_lcfg_first),
      .sched_lcfg_out_bitmap     (sched_lcfg_out_bitmap),
      .sched_lcfg_w8             (sched_lcfg_w8),
      .sched_lcfg_h_base         (sched_lcfg_h_base),
      .sched_lcfg_h_live         (sched_lcfg_h_live),
      .sched_copy_zero           (sched_copy_zero),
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
      .sched_det_start           (sched_det_start),
      .sched_det_model           (sched_det_model),
      .sched_det_nclass          (sched_det_nclass),
      .sched_det_hop             (sched_det_hop),
      .sched_det_clear           (sched_det_clear),
      .sched_det_warm            (sched_det_warm),
      .det_done                  (det_done)
  );

  tv_clock_gate u_eng_gate (
      .clk    (clk),
      .enable (sched_eng_clk_en),
      .test_en(1'b0),
      .gclk   (eclk)
  );

  tv_loop u_loop (
      .clk                       (eclk),
      .rst_n                     (rst_n),
      .sched_lcfg_valid          (sched_lcfg_valid),
      .loop_lcfg_ready           (loop_lcfg_ready),
      .loop_layer_next           (loop_layer_next),
      .loop_stream_done          (loop_stream_done),
      .loop_stream_err           (loop_stream_err),
      .sched_lcfg_kind           (sched_lcfg_kind),
      .sched_lcfg_kh             (sched_lcfg_kh),
      .sched_lcfg_kw             (sched_lcfg_kw),
      .sched_lcfg_sy2            (sched_lcfg_sy2),
      .sched_lcfg_sx2            (sched_lcfg_sx2),
      .sched_lcfg_pad_y          (sched_lcfg_pad_y),
      .sched_lcfg_pad_x          (sched_lcfg_pad_x),
      .sched_lcfg_in_ch          (sched_lcfg_in_ch),
      .sched_lcfg_out_ch         (sched_lcfg_out_ch),
      .sched_lcfg_w_offset       (sched_lcfg_w_offset),
      .sched_lcfg_w_bytes        (sched_lcfg_w_bytes),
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
      .sched_lcfg_stream         (sched_lcfg_stream),
      .sched_lcfg_in_base        (sched_lcfg_in_base),
      .sched_lcfg_tap_base       (sched_lcfg_tap_base),
      .sched_lcfg_tap_live       (sched_lcfg_tap_live),
      .sched_lcfg_ring_slot      (sched_lcfg_ring_slot),
      .sched_lcfg_ring_depth     (sched_lcfg_ring_depth),
      .sched_lcfg_ring_words     (sched_lcfg_ring_words),
      .sched_lcfg_ring_steps     (sched_lcfg_ring_steps),
      .sched_lcfg_ring_top       (sched_lcfg_ring_top),
      .sched_lcfg_tpool_n        (sched_lcfg_tpool_n),
      .sched_lcfg_in_bitmap      (sched_lcfg_in_bitmap),
      .sched_lcfg_step_words     (sched_lcfg_step_words),
      .sched_lcfg_first          (sched_lcfg_first),
      .sched_lcfg_w8             (sched_lcfg_w8),
      .sched_lcfg_h_base         (sched_lcfg_h_base),
      .sched_lcfg_h_live         (sched_lcfg_h_live),
      .sched_copy_zero           (sched_copy_zero),
      .post_step_zero            (post_step_zero),
      .sched_rd_wm_tiles         (sched_rd_wm_tiles),
      .sched_rd_wm_all           (sched_rd_wm_all),
      .sched_zero_skip           (sched_zero_skip),
      .loop_mb_layer_next        (loop_mb_layer_next),
      .sched_mb_wm_tiles         (sched_mb_wm_tiles),
      .sched_mb_wm_all           (sched_mb_wm_all),
      .loop_zf_buf               (loop_zf_buf),
      .loop_zf_word              (loop_zf_word),
      .act_zf_flags              (act_zf_flags),
      .loop_zb_valid             (loop_zb_valid),
      .act_zb_ready              (act_zb_ready),
      .loop_zb_buf               (loop_zb_buf),
      .loop_zb_word              (loop_zb_word),
      .act_zb_valid              (act_zb_valid),
      .act_zb_zero               (act_zb_zero),
      .act_zb_bits               (act_zb_bits),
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
      .loop_pass_w8              (loop_pass_w8),
      .loop_pass_h_ch            (loop_pass_h_ch),
      .loop_pass_dead_h          (loop_pass_dead_h),
      .loop_pass_late            (loop_pass_late),
      .loop_mask_valid           (loop_mask_valid),
      .loop_mask_final           (loop_mask_final),
      .loop_mask_dead            (loop_mask_dead),
      .wdec_term_valid           (wdec_term_valid),
      .loop_term_ready           (loop_term_ready),
      .wdec_term_eop             (wdec_term_eop),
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
      .wdec_term_h               (wdec_term_h),
      .wdec_check_valid          (wdec_check_valid),
      .wdec_check_err            (wdec_check_err),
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

  tv_wdec u_wdec (
      .clk                 (eclk),
      .rst_n               (rst_n),
      .loop_pass_valid     (loop_pass_valid),
      .wdec_pass_ready     (wdec_pass_ready),
      .loop_pass_kind      (loop_pass_kind),
      .loop_pass_w_offset  (loop_pass_w_offset),
      .loop_pass_w_bytes   (loop_pass_w_bytes),
      .loop_pass_taps      (loop_pass_taps),
      .loop_pass_in_ch     (loop_pass_in_ch),
      .loop_pass_out_ch    (loop_pass_out_ch),
      .loop_pass_dead      (loop_pass_dead),
      .loop_pass_first     (loop_pass_first),
      .loop_pass_w8        (loop_pass_w8),
      .loop_pass_h_ch      (loop_pass_h_ch),
      .loop_pass_dead_h    (loop_pass_dead_h),
      .loop_pass_late      (loop_pass_late),
      .loop_mask_valid     (loop_mask_valid),
      .loop_mask_final     (loop_mask_final),
      .loop_mask_dead      (loop_mask_dead),
      .wdec_slot_req       (wdec_slot_req),
      .wdec_slot_addr      (wdec_slot_addr),
      .dma_slot_gnt        (dma_rd_gnt[TV_SLOT_RD_WDEC]),
      .dma_slot_rvalid     (dma_rd_rvalid[TV_SLOT_RD_WDEC]),
      .dma_slot_rdata      (dma_rd_rdata),
      .wdec_term_valid     (wdec_term_valid),
      .loop_term_ready     (loop_term_ready),
      .wdec_term_eop       (wdec_term_eop),
      .wdec_term_neg       (wdec_term_neg),
      .wdec_term_shift     (wdec_term_shift),
      .wdec_term_first     (wdec_term_first),
      .wdec_term_last      (wdec_term_last),
      .wdec_term_oc        (wdec_term_oc),
      .wdec_term_ic        (wdec_term_ic),
      .wdec_term_tap       (wdec_term_tap),
      .wdec_term_empty     (wdec_term_empty),
      .wdec_term_dense     (wdec_term_dense),
      .wdec_term_lane_nz   (wdec_term_lane_nz),
      .wdec_term_lane_neg  (wdec_term_lane_neg),
      .wdec_term_lane_shift(wdec_term_lane_shift),
      .wdec_term_h         (wdec_term_h),
      .wdec_term_err       (unused_wdec_term_err),
      .wdec_check_valid    (wdec_check_valid),
      .wdec_check_err      (wdec_check_err),
      .wdec_drop_valid     (wdec_drop_valid),
      .wdec_drop_count     (wdec_drop_count)
  );

  tv_act u_act (
      .clk                (eclk),
      .rst_n              (rst_n),
      .loop_rd_valid      (loop_rd_valid),
      .act_rd_ready       (act_rd_ready),
      .loop_rd_buf        (loop_rd_buf),
      .loop_rd_word       (loop_rd_word),
      .loop_rd_offset     (loop_rd_offset),
      .loop_rd_mask       (loop_rd_mask),
      .loop_rd_bcast      (loop_rd_bcast),
      .loop_rd_tag        (loop_rd_tag),
      .col_stall          (col_stall),
      .act_out_valid      (act_out_valid),
      .act_out_data       (act_out_data),
      .act_out_tag        (act_out_tag),
      .post_wr_valid      (post_wr_valid),
      .post_wr_buf        (post_wr_buf),
      .post_wr_word       (post_wr_word),
      .post_wr_data       (post_wr_data),
      .sched_copy_wr_valid(sched_copy_wr_valid),
      .sched_copy_wr_word (sched_copy_wr_word),
      .sched_copy_wr_data (sched_copy_wr_data),
      .loop_zf_buf        (loop_zf_buf),
      .loop_zf_word       (loop_zf_word),
      .act_zf_flags       (act_zf_flags),
      .loop_zb_valid      (loop_zb_valid),
      .act_zb_ready       (act_zb_ready),
      .loop_zb_buf        (loop_zb_buf),
      .loop_zb_word       (loop_zb_word),
      .act_zb_valid       (act_zb_valid),
      .act_zb_zero        (act_zb_zero),
      .act_zb_bits        (act_zb_bits)
  );

  tv_col u_col (
      .clk          (eclk),
      .rst_n        (rst_n),
      .act_out_valid(act_out_valid),
      .act_out_data (act_out_data),
      .act_out_tag  (act_out_tag),
      .col_stall    (col_stall),
      .col_retire   (col_retire),
      .col_out_valid(col_out_valid),
      .post_in_ready(post_in_ready),
      .col_out_eop  (col_out_eop),
      .col_out_oc   (col_out_oc),
      .col_out_tile (col_out_tile),
      .col_out_empty(col_out_empty),
      .col_out_acc  (col_out_acc)
  );

  tv_post u_post (
      .clk                       (eclk),
      .rst_n                     (rst_n),
      .sched_lcfg_valid          (sched_lcfg_valid),
      .post_lcfg_ready           (post_lcfg_ready),
      .sched_lcfg_kind           (sched_lcfg_kind),
      .sched_lcfg_clamp          (sched_lcfg_clamp),
      .sched_lcfg_relu6_max      (sched_lcfg_relu6_max),
      .sched_lcfg_out_ch         (sched_lcfg_out_ch),
      .sched_lcfg_p_offset       (sched_lcfg_p_offset),
      .sched_lcfg_in_buf         (sched_lcfg_in_buf),
      .sched_lcfg_out_plane_words(sched_lcfg_out_plane_words),
      .sched_lcfg_sub_rows       (sched_lcfg_sub_rows),
      .sched_lcfg_pitch_log2     (sched_lcfg_pitch_log2),
      .sched_lcfg_sub_words      (sched_lcfg_sub_words),
      .sched_lcfg_out_vector     (sched_lcfg_out_vector),
      .sched_lcfg_last           (sched_lcfg_last),
      .sched_lcfg_stream         (sched_lcfg_stream),
      .sched_lcfg_out_base       (sched_lcfg_out_base),
      .sched_lcfg_out_bitmap     (sched_lcfg_out_bitmap),
      .col_out_valid             (col_out_valid),
      .post_in_ready             (post_in_ready),
      .col_out_eop               (col_out_eop),
      .col_out_oc                (col_out_oc),
      .col_out_tile              (col_out_tile),
      .col_out_empty             (col_out_empty),
      .col_out_acc               (col_out_acc),
      .post_slot_req             (post_slot_req),
      .post_slot_addr            (post_slot_addr),
      .dma_slot_gnt              (dma_rd_gnt[TV_SLOT_RD_POST]),
      .dma_slot_rvalid           (dma_rd_rvalid[TV_SLOT_RD_POST]),
      .dma_slot_rdata            (dma_rd_rdata),
      .post_wr_valid             (post_wr_valid),
      .post_wr_buf               (post_wr_buf),
      .post_wr_word              (post_wr_word),
      .post_wr_data              (post_wr_data),
      .post_tile_done            (post_tile_done),
      .post_layer_done           (post_layer_done),
      .post_step_zero            (post_step_zero),
      .post_logit_valid          (post_logit_valid),
      .post_logit_class          (post_logit_class),
      .post_logit_value          (post_logit_value),
      .post_logit_last           (post_logit_last)
  );

  tv_det u_det (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_det_cfg     (reg_det_cfg),
      .sched_det_start (sched_det_start),
      .sched_det_model (sched_det_model),
      .sched_det_nclass(sched_det_nclass),
      .sched_det_hop   (sched_det_hop),
      .sched_det_clear (sched_det_clear),
      .sched_det_warm  (sched_det_warm),
      .post_logit_valid(post_logit_valid),
      .post_logit_class(post_logit_class),
      .post_logit_value(post_logit_value),
      .post_logit_last (post_logit_last),
      .det_busy        (det_busy),
      .det_done        (det_done),
      .reg_thresh_valid(reg_thresh_valid),
      .reg_thresh_model(reg_thresh_model),
      .reg_thresh_class(reg_thresh_class),
      .reg_thresh_on   (reg_thresh_on),
      .reg_thresh_off  (reg_thresh_off),
      .reg_thresh_refr (reg_thresh_refr),
      .reg_evt_pop     (reg_evt_pop),
      .det_evt_push    (det_evt_push),
      .det_err_ovf     (det_err_ovf),
      .det_evt_count   (det_evt_count),
      .det_evt_hop     (det_evt_hop),
      .det_evt_model   (det_evt_model),
      .det_evt_class   (det_evt_class),
      .det_evt_score   (det_evt_score)
  );

endmodule
