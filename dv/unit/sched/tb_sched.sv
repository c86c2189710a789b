// tv_sched unit testbench with behavioural stand-ins for its neighbours
`timescale 1ns / 1ps

module tb_sched;

  // Ring read latency, 1 to 4 cycles (+latency=N)
  int           ring_latency = 2;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         mel_frame_valid = 1'b0;
  logic [ 31:0] mel_frame_hop = '0;
  logic         sched_frame_ack;
  logic         sched_copy_hold;
  logic         sched_ring_rd_valid;
  logic         sched_ring_rd_chan;
  logic [  5:0] sched_ring_rd_band;
  logic         mel_ring_rd_ready;
  logic         mel_ring_rvalid;
  logic [511:0] mel_ring_rdata;
  logic         reg_bind_valid = 1'b0;
  logic         reg_bind_model = 1'b0;
  logic [  1:0] reg_bind_slot = '0;
  logic         reg_bind_chan = 1'b0;
  logic [ 31:0] reg_bind_at_hop = '0;
  logic [  2:0] dma_slot_valid = '0;
  logic [  1:0] sched_bound;
  logic [  1:0] sched_pending;
  logic [  3:0] sched_model_slot;
  logic [  2:0] sched_slot_busy;
  logic         sched_busy;
  logic         sched_hop_done;
  logic [ 31:0] sched_hop_cycles;
  logic         sched_err_overrun;
  logic         sched_err_model;
  logic         sched_err_bind;
  logic         sched_err_stream;
  logic [ 47:0] reg_slot_bytes = '0;
  logic [  1:0] sched_slot_sel;
  logic         sched_slot_req;
  logic [  9:0] sched_slot_addr;
  logic         dma_slot_gnt;
  logic         dma_slot_rvalid;
  logic [255:0] dma_slot_rdata;
  logic         sched_copy_wr_valid;
  logic [  9:0] sched_copy_wr_word;
  logic [511:0] sched_copy_wr_data;
  logic         sched_eng_clk_en;
  logic         reg_zero_skip = 1'b1;
  logic         sched_zero_skip;
  logic         sched_lcfg_valid;
  logic         loop_lcfg_ready;
  logic         post_lcfg_ready;
  logic [  3:0] sched_lcfg_kind;
  logic [  2:0] sched_lcfg_kh;
  logic [  2:0] sched_lcfg_kw;
  logic         sched_lcfg_sy2;
  logic         sched_lcfg_sx2;
  logic [  2:0] sched_lcfg_pad_y;
  logic [  2:0] sched_lcfg_pad_x;
  logic [  1:0] sched_lcfg_clamp;
  logic [  7:0] sched_lcfg_relu6_max;
  logic [  8:0] sched_lcfg_in_ch;
  logic [  8:0] sched_lcfg_out_ch;
  logic [ 15:0] sched_lcfg_w_offset;
  logic [ 15:0] sched_lcfg_w_bytes;
  logic [ 15:0] sched_lcfg_p_offset;
  logic         sched_lcfg_in_buf;
  logic [  1:0] sched_lcfg_in_ly;
  logic [  1:0] sched_lcfg_in_lx;
  logic [  1:0] sched_lcfg_out_ly;
  logic [  1:0] sched_lcfg_out_lx;
  logic [  5:0] sched_lcfg_sub_rows;
  logic [  2:0] sched_lcfg_pitch_log2;
  logic [  5:0] sched_lcfg_sub_words;
  logic [  9:0] sched_lcfg_in_plane_words;
  logic [  9:0] sched_lcfg_out_plane_words;
  logic         sched_lcfg_in_vector;
  logic         sched_lcfg_out_vector;
  logic         sched_lcfg_last;
  logic         sched_lcfg_stream;
  logic [  9:0] sched_lcfg_in_base;
  logic [  9:0] sched_lcfg_out_base;
  logic [ 49:0] sched_lcfg_tap_base;
  logic [  4:0] sched_lcfg_tap_live;
  logic [  5:0] sched_lcfg_ring_slot;
  logic [  6:0] sched_lcfg_ring_depth;
  logic [  7:0] sched_lcfg_ring_words;
  logic [  6:0] sched_lcfg_ring_steps;
  logic [  9:0] sched_lcfg_ring_top;
  logic [  6:0] sched_lcfg_tpool_n;
  logic         sched_lcfg_in_bitmap;
  logic [  7:0] sched_lcfg_step_words;
  logic         sched_lcfg_first;
  logic         sched_lcfg_out_bitmap;
  logic         sched_lcfg_w8;
  logic [  9:0] sched_lcfg_h_base;
  logic         sched_lcfg_h_live;
  logic         sched_copy_zero;
  logic         loop_layer_next;
  logic         loop_stream_done;
  logic         loop_stream_err;
  logic         post_tile_done;
  logic         post_layer_done;
  logic [  9:0] sched_rd_wm_tiles;
  logic         sched_rd_wm_all;
  logic         loop_mb_layer_next;
  logic [  9:0] sched_mb_wm_tiles;
  logic         sched_mb_wm_all;
  logic         sched_det_start;
  logic         sched_det_model;
  logic [  4:0] sched_det_nclass;
  logic [ 31:0] sched_det_hop;
  logic [  1:0] sched_det_clear;
  logic         sched_det_warm;
  logic         det_done;

  always #1.302 clk = ~clk;

  tv_sched dut (.*);

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle++;

  // A stand-in that waits for ever must not hang the run
  always @(posedge clk) begin
    if (cycle == 1_000_000) begin
      $display("ERROR [%0d] watchdog: the test did not finish", cycle);
      $display("FAIL sched_unit (watchdog)");
      $finish;
    end
  end

  task automatic fail(string text);
    $display("ERROR [%0d] %s", cycle, text);
    errors++;
  endtask

  // ------------------------------------------------------------------
  // Model images
  // ------------------------------------------------------------------
  typedef struct {
    int kind, kh, kw, sy2, sx2, pad_y, pad_x, clamp, relu6;
    int in_ch, out_ch, w_offset, w_bytes, p_offset;
  } layer_t;

  // Input ring of a streaming layer, and the output word of the last one
  typedef struct {int base, rbuf, bitmap, depth, words, tpool_n, out_base, out_buf;} ring_t;

  // loaded is the BYTES of the load that made the slot valid
  typedef struct {
    int magic, n_layers, n_classes, ly0, lx0, image_bytes, loaded;
    int stream, warmup, foot0, foot1;
    layer_t layer[32];
    ring_t ring[32];
    bit w8[32];
  } model_t;

  // Expected hand-off of one layer
  typedef struct {
    int kind, in_ch, out_ch, in_buf, in_ly, in_lx, out_ly, out_lx;
    int sub_rows, pitch_log2, sub_words, in_words, out_words, in_vec, out_vec, last;
    int w_bytes, relu6;
    int first, in_bitmap, out_bitmap, step_words;
    int w8;
  } config_t;

  logic [255:0] slot_mem[3][1024];

  function automatic logic [255:0] header_word(model_t md);
    logic [255:0] w = '0;
    w[31:0] = md.magic;
    w[39:32] = md.n_layers;
    w[47:40] = md.n_classes;
    w[51:48] = md.ly0;
    w[55:52] = md.lx0;
    w[56] = md.stream;
    w[79:64] = md.image_bytes;
    w[95:80] = md.warmup;
    w[111:96] = md.foot0;
    w[127:112] = md.foot1;
    return w;
  endfunction

  function automatic logic [255:0] layer_word(layer_t ly);
    logic [255:0] w = '0;
    w[3:0] = ly.kind;
    w[6:4] = ly.kh;
    w[9:7] = ly.kw;
    w[10] = ly.sy2;
    w[11] = ly.sx2;
    w[14:12] = ly.pad_y;
    w[17:15] = ly.pad_x;
    w[19:18] = ly.clamp;
    w[27:20] = ly.relu6;
    w[39:32] = ly.in_ch - 1;
    w[47:40] = ly.out_ch - 1;
    w[79:64] = ly.w_offset;
    w[95:80] = ly.w_bytes;
    w[111:96] = ly.p_offset;
    return w;
  endfunction

  function automatic logic [255:0] ring_word(ring_t r);
    logic [255:0] w = '0;
    w[137:128] = r.base;
    w[140] = r.rbuf;
    w[141] = r.bitmap;
    w[150:144] = r.depth;
    w[159:152] = r.words;
    w[166:160] = r.tpool_n;
    w[177:168] = r.out_base;
    w[180] = r.out_buf;
    return w;
  endfunction

  task automatic load_slot(int slot, model_t md);
    for (int i = 0; i < 1024; i++) slot_mem[slot][i] = {8{$urandom()}};
    slot_mem[slot][0] = header_word(md);
    for (int i = 0; i < md.n_layers && i < 32; i++) begin
      slot_mem[slot][i+1] = layer_word(md.layer[i]) | ring_word(md.ring[i]);
      slot_mem[slot][i+1][28] = md.w8[i];
    end
    reg_slot_bytes[16*slot+:16] = md.loaded;
  endtask

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // Bytes of an INT8 dense area: for an FC, groups of 64 outputs with a block
  // of 32 bytes per element for a group of up to 32 outputs and 64 otherwise;
  // for a GRU, 3 (I + H) blocks of one group
  function automatic int int8_area(layer_t d, bit fc);
    int area = 0;
    if (!fc) return 3 * (d.in_ch + d.out_ch) * ((d.out_ch > 32) ? 64 : 32);
    for (int g = 0; g < ceil_div(d.out_ch, 64); g++)
    area += d.in_ch * ((d.out_ch - 64 * g > 32) ? 64 : 32);
    return area;
  endfunction

  // Reference checks and derived values, written from the specification
  function automatic bit reference(model_t md, output config_t cfg[32]);
    int ly, lx, ch, vec, buf_index, wsp, limit, r, p;
    if (md.magic != 32'h4B575654) return 0;
    if (md.n_layers < 1 || md.n_layers > 32 || md.n_classes < 1 || md.n_classes > 16) return 0;
    if (md.ly0 > 3 || md.lx0 > 3) return 0;
    if (md.foot0 > 768 || md.foot1 > 768) return 0;
    if (md.image_bytes % 8 != 0 || md.image_bytes < 72 || md.image_bytes > 32768) return 0;
    if (md.image_bytes != md.loaded) return 0;
    if (32 * (md.n_layers + 1) > md.image_bytes - 8) return 0;
    r = 40 >> md.ly0;
    p = 64 >> md.lx0;
    wsp = ceil_div(r * p, 64);
    limit = md.image_bytes - 8;
    ly = md.ly0;
    lx = md.lx0;
    ch = 1;
    vec = 0;
    buf_index = 0;
    for (int k = 0; k < md.n_layers; k++) begin
      layer_t d = md.layer[k];
      int out_vec, oly, olx, in_words, out_words, weights, last;
      last = (k == md.n_layers - 1);
      if (d.kind > 5 || d.kh < 1 || d.kh > 5 || d.kw < 1 || d.kw > 5) return 0;
      if (d.pad_y > 4 || d.pad_x > 4 || d.clamp == 3 || d.relu6 > 127) return 0;
      if (md.w8[k] && d.kind != 5) return 0;
      if (d.in_ch != ch) return 0;
      if (d.kind == 2 && (d.kh != 1 || d.kw != 1 || d.pad_y != 0 || d.pad_x != 0)) return 0;
      if ((d.kind == 1 || d.kind == 3 || d.kind == 4) && d.in_ch != d.out_ch) return 0;
      if (d.kind == 5) begin
        if (!vec || d.kh != 1 || d.kw != 1) return 0;
      end else if (vec) return 0;
      out_vec = (d.kind == 4 || d.kind == 5);
      if (out_vec && (d.sy2 || d.sx2)) return 0;
      if (d.sy2 && ly == 0) return 0;
      if (d.sx2 && lx == 0) return 0;
      oly = ly - d.sy2;
      olx = lx - d.sx2;
      in_words = vec ? ceil_div(d.in_ch, 64) : wsp << (ly + lx);
      out_words = out_vec ? ceil_div(d.out_ch, 64) : wsp << (oly + olx);
      if ((vec ? in_words : d.in_ch * in_words) > (buf_index ? md.foot1 : md.foot0)) return 0;
      if ((out_vec ? out_words : d.out_ch * out_words) > (buf_index ? md.foot0 : md.foot1))
        return 0;
      if (d.p_offset % 8 != 0 || d.p_offset + 8 * d.out_ch > limit) return 0;
      weights = (d.kind <= 2 || d.kind == 5);
      if (weights && d.w_offset + d.w_bytes > limit) return 0;
      if (d.kind == 5 && !md.w8[k] && (d.w_offset % 32 != 0 || d.w_bytes < 32 * ceil_div(
              d.out_ch, 64
          ) * d.in_ch))
        return 0;
      if (d.kind == 5 && md.w8[k] && (d.w_offset % 32 != 0 || d.w_bytes < int8_area(d, 1)))
        return 0;
      if (last && (!out_vec || d.out_ch != md.n_classes)) return 0;
      cfg[k].kind = d.kind;
      cfg[k].in_ch = d.in_ch;
      cfg[k].out_ch = d.out_ch;
      cfg[k].in_buf = buf_index;
      cfg[k].in_ly = ly;
      cfg[k].in_lx = lx;
      cfg[k].out_ly = oly;
      cfg[k].out_lx = olx;
      cfg[k].sub_rows = r;
      cfg[k].pitch_log2 = 6 - md.lx0;
      cfg[k].sub_words = wsp;
      cfg[k].in_words = in_words;
      cfg[k].out_words = out_words;
      cfg[k].in_vec = vec;
      cfg[k].out_vec = out_vec;
      cfg[k].last = last;
      cfg[k].w_bytes = d.w_bytes;
      cfg[k].relu6 = d.relu6;
      cfg[k].first = (k == 0);
      cfg[k].in_bitmap = 0;
      cfg[k].out_bitmap = 0;
      cfg[k].step_words = 0;
      cfg[k].w8 = md.w8[k];
      ly = oly;
      lx = olx;
      ch = d.out_ch;
      vec = out_vec;
      buf_index = 1 - buf_index;
    end
    return 1;
  endfunction

  // A legal model: conv, depthwise, pointwise, GAP, FC
  function automatic model_t base_model(int ly0, int lx0, int classes);
    model_t md;
    md.magic = 32'h4B575654;
    md.n_layers = 5;
    md.n_classes = classes;
    md.ly0 = ly0;
    md.lx0 = lx0;
    md.image_bytes = 16384;
    md.loaded = 16384;
    md.stream = 0;
    md.warmup = 0;
    md.foot0 = 768;
    md.foot1 = 768;
    md.w8 = '{default: 0};
    for (int k = 0; k < 32; k++) begin
      md.layer[k] = '{
          kind: 2,
          kh: 1,
          kw: 1,
          sy2: 0,
          sx2: 0,
          pad_y: 0,
          pad_x: 0,
          clamp: 1,
          relu6: 0,
          in_ch: 8,
          out_ch: 8,
          w_offset: 2048,
          w_bytes: 256,
          p_offset: 8192
      };
    end
    md.layer[0] = '{
        kind: 0,
        kh: 3,
        kw: 3,
        sy2: (ly0 > 0),
        sx2: (lx0 > 0),
        pad_y: 1,
        pad_x: 1,
        clamp: 2,
        relu6: 96,
        in_ch: 1,
        out_ch: 8,
        w_offset: 1024,
        w_bytes: 100,
        p_offset: 8192
    };
    md.layer[1] = '{
        kind: 1,
        kh: 3,
        kw: 3,
        sy2: 0,
        sx2: 0,
        pad_y: 1,
        pad_x: 1,
        clamp: 1,
        relu6: 0,
        in_ch: 8,
        out_ch: 8,
        w_offset: 1200,
        w_bytes: 60,
        p_offset: 8256
    };
    md.layer[2] = '{
        kind: 2,
        kh: 1,
        kw: 1,
        sy2: 0,
        sx2: 0,
        pad_y: 0,
        pad_x: 0,
        clamp: 1,
        relu6: 0,
        in_ch: 8,
        out_ch: 16,
        w_offset: 1300,
        w_bytes: 100,
        p_offset: 8320
    };
    md.layer[3] = '{
        kind: 4,
        kh: 1,
        kw: 1,
        sy2: 0,
        sx2: 0,
        pad_y: 0,
        pad_x: 0,
        clamp: 0,
        relu6: 0,
        in_ch: 16,
        out_ch: 16,
        w_offset: 0,
        w_bytes: 0,
        p_offset: 8448
    };
    md.layer[4] = '{
        kind: 5,
        kh: 1,
        kw: 1,
        sy2: 0,
        sx2: 0,
        pad_y: 0,
        pad_x: 0,
        clamp: 0,
        relu6: 0,
        in_ch: 16,
        out_ch: classes,
        w_offset: 4096,
        w_bytes: 512,
        p_offset: 8576
    };
    return md;
  endfunction

  // ------------------------------------------------------------------
  // tv_mel stand-in: rings, frames, ring reads
  // ------------------------------------------------------------------
  logic [7:0] ring[2][40][64];
  logic [7:0] ring_at_start[2][40][64];
  int ready_percent = 100;
  logic [511:0] ring_pipe[4];
  logic ring_pipe_valid[4];

  always @(negedge clk) mel_ring_rd_ready <= ($urandom_range(1, 100) <= ready_percent);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) ring_pipe_valid[i] <= 1'b0;
    end else begin
      logic [511:0] row;
      for (int x = 0; x < 64; x++) row[x*8+:8] = ring[sched_ring_rd_chan][sched_ring_rd_band][x];
      ring_pipe_valid[0] <= sched_ring_rd_valid && mel_ring_rd_ready;
      ring_pipe[0] <= row;
      for (int i = 1; i < 4; i++) begin
        ring_pipe_valid[i] <= ring_pipe_valid[i-1];
        ring_pipe[i] <= ring_pipe[i-1];
      end
      if (sched_ring_rd_valid && mel_ring_rd_ready) begin
        if (copy_read_cycle < 0) copy_read_cycle = cycle;
        if (!sched_copy_hold) fail("ring read while sched_copy_hold is low");
        if (sched_ring_rd_band >= 40) fail("ring band out of range");
      end
    end
  end

  assign mel_ring_rvalid = ring_pipe_valid[ring_latency-1];
  assign mel_ring_rdata  = ring_pipe[ring_latency-1];

  int next_hop = 0;
  int frames_sent = 0;

  // Newest frame of a new ring: random, all zero, or zero but for one band
  typedef enum {
    FrameRandom,
    FrameSilent,
    FrameOneBand
  } frame_mode_t;
  frame_mode_t frame_mode = FrameRandom;

  // Write a new frame into the rings (only while the hold is low) and offer it
  task automatic send_frame(bit expect_overrun = 0);
    int wait_cycles = 0;
    while (sched_copy_hold) @(posedge clk);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 40; y++) for (int x = 0; x < 64; x++) ring[c][y][x] = $urandom();
    if (frame_mode != FrameRandom)
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < 40; y++) ring[c][y][63] = 8'h0;
        if (frame_mode == FrameOneBand)
          ring[c][$urandom_range(0, 39)][63] = 8'($urandom_range(1, 255));
      end
    @(negedge clk);
    mel_frame_valid = 1'b1;
    mel_frame_hop   = next_hop;
    if (!expect_overrun) ring_at_start = ring;
    @(posedge clk);
    while (!sched_frame_ack) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles != 1) fail($sformatf("ack came %0d cycles after the frame", wait_cycles));
    if (expect_overrun != sched_err_overrun) fail("overrun pulse does not match");
    if (!expect_overrun && !sched_copy_hold) fail("copy hold not raised with the ack");
    @(negedge clk);
    mel_frame_valid = 1'b0;
    next_hop++;
    frames_sent++;
  endtask

  // ------------------------------------------------------------------
  // tv_dma stand-in: grant with random delay, data two cycles later
  // ------------------------------------------------------------------
  logic [255:0] slot_pipe[2];
  logic slot_pipe_valid[2];
  int grant_percent = 60;

  always @(negedge clk) dma_slot_gnt <= sched_slot_req && ($urandom_range(1, 100) <= grant_percent);

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_pipe_valid[0] <= 1'b0;
      slot_pipe_valid[1] <= 1'b0;
    end else begin
      slot_pipe_valid[0] <= dma_slot_gnt && sched_slot_req;
      slot_pipe[0] <= slot_mem[sched_slot_sel][sched_slot_addr];
      slot_pipe_valid[1] <= slot_pipe_valid[0];
      slot_pipe[1] <= slot_pipe[0];
      if (dma_slot_gnt && sched_slot_req && sched_slot_sel == 3) fail("read from slot 3");
    end
  end

  assign dma_slot_rvalid = slot_pipe_valid[1];
  assign dma_slot_rdata  = slot_pipe[1];

  // ------------------------------------------------------------------
  // tv_loop and tv_post stand-ins with tv_act buffer 0 capture
  // ------------------------------------------------------------------
  // A layer as the stand-ins hold it. A no-wait layer issues no read that
  // needs its input, like a convolution whose filters are all pruned.
  typedef struct {
    config_t c;
    int layer;
    bit no_wait;
    bit stream;
  } job_t;

  config_t seen_cfg[2][$];

  // Streaming fields of a hand-off
  typedef struct {
    int stream, kind, in_buf, in_words, out_words, in_base, out_base;
    logic [49:0] tap_base;
    logic [4:0] tap_live;
    int slot, depth, words, steps, top, tpool_n, last;
    int first, in_bitmap, out_bitmap, step_words;
    int w8, h_base, h_live, clamp, in_ch, out_ch, p_offset, out_vec;
  } ring_cfg_t;
  ring_cfg_t seen_ring[2][$];
  job_t loop_queue[$];
  job_t post_queue[$];
  int loop_percent = 50;
  int post_percent = 50;
  int post_slow = 0;
  int no_wait_percent = 0;
  bit loop_took, post_took;
  int hand_layer = 0;
  int layers_pending = 0;
  logic [511:0] buffer0[3][768];
  int writes_per_word[3][768];
  int copy_writes = 0;
  int copy_words = 0;
  int copy_first_cycle = -1;
  int copy_read_cycle = -1;
  int copy_last_cycle = -1;
  int copy_zero_seen[3] = '{-1, -1, -1};

  // Progress of the running model per layer, and the layer tv_loop issues
  int loop_layer = -1;
  int loop_in_words = 0;
  int tiles_read[32];
  int tiles_written[32];
  bit layer_written[32];

  // Stream reports of tv_loop: one per layer it takes, in layer order. The
  // plan names the layer whose stream fails, per model, or -1.
  typedef struct {
    int layer;
    int model;
    bit err;
  } stream_t;
  stream_t stream_queue[$];
  int fail_plan[2] = '{-1, -1};
  int stream_mode = -1;
  int streams_good = 0;
  bit stream_stopped = 0;
  bit stream_closed = 0;
  int stop_layer = -1;
  int stop_model = 0;
  int stream_pulses[2] = '{0, 0};
  int stream_errors_total = 0;

  // Stream error coverage
  int errors_in_drain = 0;
  int errors_before_own_drain = 0;
  int errors_after_own_drain = 0;
  int errors_waiting_model = 0;

  // Overlap coverage
  int wm_low_reads = 0;
  int vector_waits = 0;
  int tile_reads = 0;
  int overlap_handoffs = 0;
  int overlap_starts = 0;
  int lagging_starts = 0;

  // Mask builder of tv_loop. It begins every layer tv_loop takes, in order,
  // either as soon as it can or only after tv_loop has started that layer,
  // and always before tv_post has written that layer. With build_gates set
  // it also builds one mask per tile under the builder watermark, and
  // tv_loop reads a tile only once its mask is built.
  // build_layer is the layer it works on, -1 from the end of a model until
  // the next model's first layer.
  job_t build_queue[$];
  bit build_gates = 0;
  int build_mode = -1;
  int build_layer = -1;
  int build_need0 = 0;
  bit build_stream_layer = 0;
  bit build_closed = 0;
  bit build_copy_started = 0;
  int since_copy_write = 0;
  bit loop_started[32];
  bit built_began[32];
  int built_tiles[32];

  // Builder coverage
  int build_ahead = 0;
  int build_behind = 0;
  int build_tile_reads = 0;
  int build_vector_waits = 0;
  int build_copy_waits = 0;
  int build_model1 = 0;
  int build_stream = 0;
  int build_restarts = 0;
  int build_barrier = 0;

  always @(negedge clk) begin
    loop_lcfg_ready <= sched_eng_clk_en && !loop_took && (loop_queue.size() < 2) && ($urandom_range(
        1, 100
    ) <= loop_percent);
    post_lcfg_ready <= sched_eng_clk_en && !post_took && (post_queue.size() < 2) && ($urandom_range(
        1, 100
    ) <= post_percent);
  end

  always @(posedge clk) begin
    config_t c;
    bit loop_take, post_take;
    c.kind = sched_lcfg_kind;
    c.in_ch = sched_lcfg_in_ch;
    c.out_ch = sched_lcfg_out_ch;
    c.in_buf = sched_lcfg_in_buf;
    c.in_ly = sched_lcfg_in_ly;
    c.in_lx = sched_lcfg_in_lx;
    c.out_ly = sched_lcfg_out_ly;
    c.out_lx = sched_lcfg_out_lx;
    c.sub_rows = sched_lcfg_sub_rows;
    c.pitch_log2 = sched_lcfg_pitch_log2;
    c.sub_words = sched_lcfg_sub_words;
    c.in_words = sched_lcfg_in_plane_words;
    c.out_words = sched_lcfg_out_plane_words;
    c.in_vec = sched_lcfg_in_vector;
    c.out_vec = sched_lcfg_out_vector;
    c.last = sched_lcfg_last;
    c.w_bytes = sched_lcfg_w_bytes;
    c.relu6 = sched_lcfg_relu6_max;
    c.first = sched_lcfg_first;
    c.in_bitmap = sched_lcfg_in_bitmap;
    c.out_bitmap = sched_lcfg_out_bitmap;
    c.step_words = sched_lcfg_step_words;
    c.w8 = sched_lcfg_w8;
    loop_take = sched_lcfg_valid && loop_lcfg_ready;
    post_take = sched_lcfg_valid && post_lcfg_ready;

    // First take of a model's layer 0: the previous model must be drained
    if ((loop_take || post_take) && !loop_took && !post_took && hand_layer == 0) begin
      if (layers_pending != 0 || loop_queue.size() != 0 || post_queue.size() != 0)
        fail("next model handed off before the previous one finished");
      if (stream_stopped) fail("next model handed off before STREAM_BAD was reported");
      streams_good  = 0;
      stream_closed = 0;
      for (int k = 0; k < 32; k++) begin
        tiles_read[k] = 0;
        tiles_written[k] = 0;
        layer_written[k] = 0;
        loop_started[k] = 0;
        built_began[k] = 0;
        built_tiles[k] = 0;
      end
    end
    // A layer waits for the good stream report of every layer before it
    if (sched_lcfg_valid && hand_layer > streams_good)
      fail($sformatf("layer %0d offered with %0d good stream reports", hand_layer, streams_good));
    if (sched_lcfg_valid && stream_stopped && hand_layer > stop_layer)
      fail($sformatf("layer %0d offered after the stream error of layer %0d", hand_layer, stop_layer
           ));

    if (loop_take) begin
      stream_queue.push_back('{layer: hand_layer, model: dut.model,
                             err: fail_plan[dut.model] == hand_layer});
      loop_took <= 1'b1;
      loop_queue.push_back('{c: c, layer: hand_layer,
                           no_wait:
                           (
                           hand_layer > 0
                           ) && (
                           c.kind <= 2
                           ) && (
                           $urandom_range(1, 100) <= no_wait_percent
                           ),
                           stream: sched_lcfg_stream});
      build_queue.push_back(loop_queue[$]);
    end
    if (post_take) begin
      post_took <= 1'b1;
      post_queue.push_back('{c: c, layer: hand_layer, no_wait: 1'b0, stream: sched_lcfg_stream
                           });
    end
    if (!sched_lcfg_valid) begin
      loop_took <= 1'b0;
      post_took <= 1'b0;
    end

    if (sched_lcfg_valid && (loop_took || loop_take) && (post_took || post_take)) begin
      seen_cfg[dut.model].push_back(c);
      seen_ring[dut.model].push_back(
          '{stream: sched_lcfg_stream, kind: sched_lcfg_kind, in_buf: sched_lcfg_in_buf,
          in_words: sched_lcfg_in_plane_words, out_words: sched_lcfg_out_plane_words,
          in_base: sched_lcfg_in_base, out_base: sched_lcfg_out_base,
          tap_base: sched_lcfg_tap_base, tap_live: sched_lcfg_tap_live,
          slot: sched_lcfg_ring_slot, depth: sched_lcfg_ring_depth, words: sched_lcfg_ring_words,
          steps: sched_lcfg_ring_steps, top: sched_lcfg_ring_top, tpool_n: sched_lcfg_tpool_n,
          last: sched_lcfg_last, first: sched_lcfg_first, in_bitmap: sched_lcfg_in_bitmap,
          out_bitmap: sched_lcfg_out_bitmap, step_words: sched_lcfg_step_words,
          w8: sched_lcfg_w8, h_base: sched_lcfg_h_base, h_live: sched_lcfg_h_live,
          clamp: sched_lcfg_clamp, in_ch: sched_lcfg_in_ch, out_ch: sched_lcfg_out_ch,
          p_offset: sched_lcfg_p_offset, out_vec: sched_lcfg_out_vector});
      if (!sched_eng_clk_en) fail("layer handed off with the engine clock off");
      if (hand_layer > 0 && !layer_written[hand_layer-1]) overlap_handoffs++;
      layers_pending++;
      hand_layer = c.last ? 0 : hand_layer + 1;
    end

    if (sched_ring_rd_valid && mel_ring_rd_ready && sched_ring_rd_band == 6'd0) begin
      copy_words = 0;
      if (build_layer < 0) build_copy_started = 1;
    end
    if (sched_copy_wr_valid) begin
      if (!sched_eng_clk_en) fail("copy write with the engine clock off");
      // The slot select tells which model's copy this is
      buffer0[sched_slot_sel][sched_copy_wr_word] = sched_copy_wr_data;
      writes_per_word[sched_slot_sel][sched_copy_wr_word]++;
      copy_writes++;
      copy_words++;
      if (copy_first_cycle < 0) copy_first_cycle = cycle;
      copy_last_cycle = cycle;
      copy_zero_seen[sched_slot_sel] = sched_copy_zero;
    end
  end

  // A read of tile `need` input words deep must find them written
  task automatic check_read(job_t j, int need);
    if (j.layer == 0) begin
      if (copy_words < (dut.stream ? 1 : j.c.in_words))
        fail($sformatf("layer 0 read with %0d of %0d copy words written", copy_words, j.c.in_words
             ));
    end else if (!layer_written[j.layer-1] && (j.c.in_vec || tiles_written[j.layer-1] < need)) begin
      fail($sformatf(
           "layer %0d read %0d words deep with %0d tiles of layer %0d written",
           j.layer,
           need,
           tiles_written[j.layer-1],
           j.layer - 1
           ));
    end
  endtask

  // Input words reached by tile t of tiles; the last tile needs all of them
  function automatic int tile_need(job_t j, int t, int tiles);
    return (t == tiles - 1) ? j.c.in_words + 1 : ((t + 1) * j.c.in_words + tiles - 1) / tiles;
  endfunction

  // tv_loop: pulse loop_layer_next, then read tile by tile under the watermark
  task automatic loop_engine();
    forever begin
      job_t j;
      int tiles, need;
      while (loop_queue.size() == 0) @(posedge clk);
      j = loop_queue[0];
      repeat ($urandom_range(0, 3)) @(posedge clk);
      @(negedge clk);
      loop_layer_next = 1'b1;
      @(posedge clk);
      loop_layer = j.layer;
      loop_in_words = j.c.in_words;
      loop_started[j.layer] = 1;
      if (j.layer > 0 && !layer_written[j.layer-1]) overlap_starts++;
      if (j.layer > 1 && !layer_written[j.layer-2]) lagging_starts++;
      @(negedge clk);
      loop_layer_next = 1'b0;
      tiles = j.c.out_vec ? 1 : j.c.out_words;
      for (int t = 0; t < tiles; t++) begin
        // A pass goes out only once its mask is built, when the builder gates
        while (build_gates && built_tiles[j.layer] <= t) @(negedge clk);
        need = tile_need(j, t, tiles);
        while (!j.no_wait && !(sched_rd_wm_all || (!j.c.in_vec && sched_rd_wm_tiles >= need))) begin
          if (j.layer == 0) wm_low_reads++;
          if (j.c.in_vec) vector_waits++;
          @(negedge clk);
        end
        if (!j.no_wait) begin
          if (!sched_rd_wm_all) tile_reads++;
          check_read(j, need);
        end
        tiles_read[j.layer] = t + 1;
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      void'(loop_queue.pop_front());
    end
  endtask

  task automatic build_engine();
    forever begin
      job_t j;
      int mode, tiles;
      while (build_queue.size() == 0) @(posedge clk);
      j = build_queue[0];
      mode = (build_mode >= 0) ? build_mode : $urandom_range(0, 1);
      if (mode == 1) while (!loop_started[j.layer]) @(posedge clk);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      @(negedge clk);
      loop_mb_layer_next = 1'b1;
      @(posedge clk);
      build_layer = j.layer;
      build_need0 = j.stream ? 1 : j.c.in_words;
      build_stream_layer = j.stream;
      built_began[j.layer] = 1;
      if (loop_started[j.layer]) build_behind++;
      else build_ahead++;
      if (dut.model) build_model1++;
      if (j.stream) build_stream++;
      @(negedge clk);
      loop_mb_layer_next = 1'b0;
      if (build_gates) begin
        tiles = j.c.out_vec ? 1 : j.c.out_words;
        for (int t = 0; t < tiles; t++) begin
          int need = tile_need(j, t, tiles);
          while (!(sched_mb_wm_all || (!j.c.in_vec && sched_mb_wm_tiles >= need))) begin
            if (j.layer == 0) build_copy_waits++;
            if (j.c.in_vec) build_vector_waits++;
            @(negedge clk);
          end
          if (!sched_mb_wm_all) build_tile_reads++;
          check_read(j, need);
          built_tiles[j.layer] = t + 1;
          repeat ($urandom_range(0, 2)) @(negedge clk);
        end
      end
      void'(build_queue.pop_front());
    end
  endtask

  // The builder watermark describes the producer of the builder's layer,
  // compared in every cycle with the testbench's own counts

  always @(negedge clk) begin
    if (sched_copy_wr_valid) since_copy_write = 0;
    else if (since_copy_write < 1000) since_copy_write++;
    if (rst_n && build_layer == 0) begin
      if (sched_mb_wm_tiles != 0) fail("builder tile watermark on the copy");
      if (sched_mb_wm_all && copy_words < build_need0)
        fail("builder watermark open before the copy is written");
      if (!sched_mb_wm_all && build_copy_started && copy_words >= build_need0 &&
          since_copy_write >= 2)
        fail("builder watermark still closed two cycles after the last copy write");
    end else if (rst_n && build_layer > 0) begin
      bit expect_all;
      int expect_tiles;
      expect_all   = layer_written[build_layer-1];
      expect_tiles = (expect_all || build_stream_layer) ? 0 : tiles_written[build_layer-1];
      if (build_stream_layer && !expect_all && tiles_written[build_layer-1] != 0) build_barrier++;
      if (sched_mb_wm_all != expect_all || sched_mb_wm_tiles != expect_tiles)
        fail($sformatf(
             "builder on layer %0d watermark %0d/%0d, expected %0d/%0d",
             build_layer,
             sched_mb_wm_all,
             sched_mb_wm_tiles,
             expect_all,
             expect_tiles
             ));
    end else if (rst_n) begin
      // Between models the old layer's watermark may stand until the next
      // model restarts the counts, and then it stays closed
      if (sched_mb_wm_tiles != 0) fail("builder tile watermark between models");
      if (sched_mb_wm_all && build_closed) fail("builder watermark opened again between models");
      if (sched_mb_wm_all && sched_copy_wr_valid) fail("builder watermark open at a copy write");
      if (!sched_mb_wm_all && !build_closed) begin
        build_closed = 1;
        build_restarts++;
      end
    end
  end

  // End of a model for the builder checker
  function automatic void build_model_end();
    build_layer = -1;
    build_closed = 0;
    build_copy_started = 0;
  endfunction

  // tv_loop stream reports: soon after the take, after the layer's first
  // read, or after the layer has been written, so a report can land before,
  // between or after the tile and layer pulses of this and the previous layer
  task automatic stream_engine();
    forever begin
      stream_t st;
      int mode;
      while (stream_queue.size() == 0) @(posedge clk);
      st   = stream_queue[0];
      mode = (stream_mode >= 0) ? stream_mode : $urandom_range(0, 2);
      case (mode)
        0: repeat ($urandom_range(0, 3)) @(posedge clk);
        1: begin
          while (tiles_read[st.layer] == 0) @(posedge clk);
          repeat ($urandom_range(0, 4)) @(posedge clk);
        end
        default: begin
          while (!layer_written[st.layer]) @(posedge clk);
          repeat ($urandom_range(0, 6)) @(posedge clk);
        end
      endcase
      @(negedge clk);
      loop_stream_done = 1'b1;
      loop_stream_err  = st.err;
      @(posedge clk);
      if (!sched_eng_clk_en) fail("stream report with the engine clock off");
      if (st.err) begin
        if (st.layer > 0 && !layer_written[st.layer-1]) errors_in_drain++;
        if (layer_written[st.layer]) errors_after_own_drain++;
        else errors_before_own_drain++;
        if (st.model == 0 && sched_bound[1]) errors_waiting_model++;
      end
      // The count moves after the edge that takes the pulse, so a layer
      // offered in the pulse's own cycle is still caught
      @(negedge clk);
      loop_stream_done = 1'b0;
      loop_stream_err  = 1'b0;
      if (st.err) begin
        stream_stopped = 1;
        stop_layer = st.layer;
        stop_model = st.model;
        stream_errors_total++;
      end else begin
        streams_good++;
      end
      void'(stream_queue.pop_front());
    end
  endtask

  // A failed model ends once its failing layer is written, and STREAM_BAD
  // follows that, before the next model starts
  always @(posedge clk) begin
    if (rst_n) begin
      if (stream_stopped && !stream_closed && layer_written[stop_layer]) begin
        stream_closed = 1;
        hand_layer = 0;
        loop_layer = -1;
        build_model_end();
      end
      if (sched_err_stream) begin
        if (!stream_stopped) fail("STREAM_BAD without a stream error");
        else if (!stream_closed) fail("STREAM_BAD before the failing layer was written");
        else begin
          stream_pulses[stop_model]++;
          stream_stopped = 0;
        end
      end
    end
  end

  // tv_post: tile done after the tile's reads, layer done with the last tile
  task automatic post_engine();
    forever begin
      job_t j;
      int   tiles;
      while (post_queue.size() == 0) @(posedge clk);
      j = post_queue[0];
      tiles = j.c.out_vec ? 1 : j.c.out_words;
      for (int t = 0; t < tiles; t++) begin
        while (tiles_read[j.layer] <= t) @(posedge clk);
        repeat ($urandom_range(1, 4 + post_slow)) @(posedge clk);

        // The builder begins every layer before its last write
        if (t == tiles - 1) while (!built_began[j.layer]) @(posedge clk);
        @(negedge clk);
        post_tile_done  = 1'b1;
        post_layer_done = (t == tiles - 1);
        @(posedge clk);
        if (!sched_eng_clk_en) fail("tile done with the engine clock off");
        tiles_written[j.layer] = t + 1;
        if (t == tiles - 1) begin
          layer_written[j.layer] = 1;
          layers_pending--;
          if (j.c.last) begin
            loop_layer = -1;
            build_model_end();
          end
        end
        @(negedge clk);
        post_tile_done  = 1'b0;
        post_layer_done = 1'b0;
      end
      void'(post_queue.pop_front());
    end
  endtask

  // The watermark always describes the producer of tv_loop's layer
  always @(negedge clk) begin
    if (rst_n && loop_layer == 0) begin
      if (sched_rd_wm_all && copy_words < (dut.stream ? 1 : loop_in_words))
        fail("watermark open before the copy is written");
      if (sched_rd_wm_tiles != 0) fail("tile watermark on the copy");
    end else if (rst_n && loop_layer > 0) begin
      bit expect_all;
      int expect_tiles;
      expect_all   = layer_written[loop_layer-1];
      expect_tiles = (expect_all || dut.stream) ? 0 : tiles_written[loop_layer-1];
      if (sched_rd_wm_all != expect_all || sched_rd_wm_tiles != expect_tiles)
        fail($sformatf(
             "layer %0d watermark %0d/%0d, expected %0d/%0d",
             loop_layer,
             sched_rd_wm_all,
             sched_rd_wm_tiles,
             expect_all,
             expect_tiles
             ));
    end
  end

  // ------------------------------------------------------------------
  // Skipping enable
  // ------------------------------------------------------------------
  // CTRL.ZERO_SKIP flips at random, during hops and between them. The value
  // of the cycle in which tv_sched sees the frame must show from the ack on
  // and hold until the next hop start.
  logic skip_last = 1'b1;
  logic skip_expect = 1'b0;
  int skip_starts[2] = '{0, 0};
  int skip_flips_in_hop = 0;

  task automatic skip_flipper();
    forever begin
      repeat ($urandom_range(1, 40)) @(negedge clk);
      reg_zero_skip = !reg_zero_skip;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_expect = 1'b0;
    end else begin
      if (sched_frame_ack && !sched_err_overrun) begin
        skip_expect = skip_last;
        skip_starts[skip_last]++;
      end
      if (sched_zero_skip !== skip_expect)
        fail($sformatf("sched_zero_skip %b, expected %b", sched_zero_skip, skip_expect));
      if (sched_busy && !sched_frame_ack && reg_zero_skip != skip_last) skip_flips_in_hop++;
    end
    skip_last = reg_zero_skip;
  end

  // ------------------------------------------------------------------
  // tv_det stand-in
  // ------------------------------------------------------------------
  int det_starts[$];
  int det_nclass[$];
  int det_hops[$];
  int det_warm[$];
  bit det_busy_model = 0;

  always @(posedge clk) begin
    if (sched_det_start) begin
      if (det_busy_model) fail("det start while a decision runs");
      det_busy_model = 1;
      det_starts.push_back(sched_det_model);
      det_nclass.push_back(sched_det_nclass);
      det_hops.push_back(sched_det_hop);
      det_warm.push_back(sched_det_warm);
      fork
        begin
          // The decision may end before or after the last layer's done
          if ($urandom_range(0, 1) == 0) while (layers_pending != 0) @(posedge clk);
          repeat ($urandom_range(5, 60)) @(posedge clk);
          @(negedge clk);
          det_done = 1'b1;
          det_busy_model = 0;
          @(posedge clk);
          @(negedge clk);
          det_done = 1'b0;
        end
      join_none
    end
  end

  // Hop timing, sampled on the clock edge
  realtime ack_time;
  realtime det_done_time;
  realtime hop_done_time;

  always @(posedge clk) begin
    if (sched_frame_ack && !sched_err_overrun) ack_time = $realtime;
    if (det_done) det_done_time = $realtime;
    if (sched_hop_done) hop_done_time = $realtime;
  end

  // Hop end observation
  int hop_done_count = 0;
  int model_errors = 0;
  int bind_errors = 0;
  int overruns = 0;
  int clears[2] = '{0, 0};
  int hop_done_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sched_hop_done) begin
        hop_done_count++;
        hop_done_cycle = cycle;
      end
      if (sched_err_model) model_errors++;
      if (sched_err_bind) bind_errors++;
      if (sched_err_overrun) overruns++;
      if (sched_det_clear[0]) clears[0]++;
      if (sched_det_clear[1]) clears[1]++;
      if (!sched_busy && !sched_hop_done && sched_eng_clk_en && cycle > hop_done_cycle + 5 &&
          hop_done_count > 0)
        fail("engine clock open between hops");
    end
  end

  // Descriptor results
  // A check result follows its slot word by exactly three cycles, also in
  // the first cycles after a reset.
  logic [2:0] desc_words;

  always @(negedge clk) begin
    if (!rst_n) begin
      desc_words <= 3'b000;
    end else begin
      if (dut.u_desc.result_valid && !desc_words[2]) fail("descriptor result without a slot word");
      if (!dut.u_desc.result_valid && desc_words[2]) fail("slot word without a descriptor result");
      desc_words <= {desc_words[1:0], dut.u_desc.word_valid};
    end
  end

  // ------------------------------------------------------------------
  // Stimulus helpers
  // ------------------------------------------------------------------
  task automatic send_bind(int model, int slot, int chan, int at_hop);
    @(negedge clk);
    reg_bind_valid  = 1'b1;
    reg_bind_model  = model[0];
    reg_bind_slot   = slot[1:0];
    reg_bind_chan   = chan[0];
    reg_bind_at_hop = at_hop;
    @(negedge clk);
    reg_bind_valid = 1'b0;

    // The header of the new image is read while no hop runs, and the bind
    // is due only once that read is done
    for (int k = 0; k < 64 && !sched_busy && dut.u_bind.want_header != 0; k++) @(negedge clk);
  endtask

  task automatic wait_hop_end();
    int guard = 0;
    @(posedge clk);
    while (sched_busy) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("hop does not end");
        break;
      end
    end
    repeat (6) @(posedge clk);
    if (stream_stopped) begin
      fail("stream error not reported by the end of the hop");
      stream_stopped = 0;
    end
  endtask

  // Expected buffer 0 word for the copy, from the specification's layout
  function automatic logic [511:0] expected_word(int chan, int ly0, int lx0, int w);
    int r = 40 >> ly0;
    int p = 64 >> lx0;
    int wsp = ceil_div(r * p, 64);
    int sp = w / wsp;
    int j = w % wsp;
    int py = sp >> lx0;
    int px = sp & ((1 << lx0) - 1);
    logic [511:0] v = '0;
    for (int b = 0; b < 64; b++) begin
      int pos = 64 * j + b;
      int row = pos / p;
      int col = pos % p;
      if (row < r) v[b*8+:8] = ring_at_start[chan][(row<<ly0)+py][(col<<lx0)+px];
    end
    return v;
  endfunction

  task automatic check_copy(string name, int slot, int chan, int ly0, int lx0);
    int r = 40 >> ly0;
    int wsp = ceil_div(r * (64 >> lx0), 64);
    int words = wsp << (ly0 + lx0);
    for (int w = 0; w < 768; w++) begin
      if (w < words) begin
        if (writes_per_word[slot][w] != 1)
          fail($sformatf("%s: word %0d written %0d times", name, w, writes_per_word[slot][w]));
        else if (buffer0[slot][w] !== expected_word(chan, ly0, lx0, w))
          fail($sformatf("%s: word %0d differs", name, w));
      end else if (writes_per_word[slot][w] != 0) begin
        fail($sformatf("%s: word %0d outside the plane written", name, w));
      end
    end
  endtask

  task automatic clear_capture();
    for (int sl = 0; sl < 3; sl++) for (int w = 0; w < 768; w++) writes_per_word[sl][w] = 0;
    copy_writes = 0;
    copy_first_cycle = -1;
    copy_read_cycle = -1;
    copy_last_cycle = -1;
    copy_zero_seen = '{-1, -1, -1};
    seen_cfg[0].delete();
    seen_cfg[1].delete();
    det_starts.delete();
    det_nclass.delete();
    det_hops.delete();
    det_warm.delete();
    seen_ring[0].delete();
    seen_ring[1].delete();
    stream_pulses = '{0, 0};
  endtask

  task automatic check_configs(string name, int model, model_t md);
    config_t expect_cfg[32];
    if (!reference(md, expect_cfg)) begin
      fail($sformatf("%s: reference rejects the model", name));
      return;
    end
    if (seen_cfg[model].size() != md.n_layers) begin
      fail($sformatf(
           "%s: %0d layers handed off, expected %0d", name, seen_cfg[model].size(), md.n_layers));
      return;
    end
    for (int k = 0; k < md.n_layers; k++) begin
      if (seen_cfg[model][k] != expect_cfg[k]) begin
        config_t s = seen_cfg[model][k];
        config_t e = expect_cfg[k];
        fail($sformatf(
             "%s: layer %0d config differs (words %0d/%0d vs %0d/%0d, buf %0d vs %0d)",
             name,
             k,
             s.in_words,
             s.out_words,
             e.in_words,
             e.out_words,
             s.in_buf,
             e.in_buf
             ));
      end
    end
  endtask

  // One hop with model 0 only, checks the copy, configs and detection
  task automatic run_one(string name, model_t md, int chan, bit expect_ok);
    int errs_before = model_errors;
    int hops_before = hop_done_count;
    int det_before;
    clear_capture();
    load_slot(0, md);
    send_frame();
    wait_hop_end();
    if (hop_done_count != hops_before + 1) fail($sformatf("%s: no hop done", name));
    if (expect_ok) begin
      if (model_errors != errs_before) fail($sformatf("%s: MODEL_BAD on a legal model", name));
      check_configs(name, 0, md);
      check_copy(name, 0, chan, md.ly0, md.lx0);
      if (det_starts.size() != 1 || det_starts[0] != 0 || det_nclass[0] != md.n_classes ||
          det_hops[0] != next_hop - 1)
        fail($sformatf("%s: detection start wrong", name));
      if (ready_percent == 100 && copy_last_cycle - copy_read_cycle + 1 > 73 + ring_latency)
        fail($sformatf("%s: copy took %0d cycles", name, copy_last_cycle - copy_read_cycle + 1));
      $display("%s: copy %0d writes, %0d cycles from the first ring read, hop %0d cycles", name,
               copy_writes, copy_last_cycle - copy_read_cycle + 1, sched_hop_cycles);
      if (sched_hop_cycles != int'((det_done_time - ack_time) / 2.604))
        fail($sformatf(
             "%s: hop cycles %0d, expected %0d",
             name,
             sched_hop_cycles,
             int'((det_done_time - ack_time) / 2.604)
             ));
    end else begin
      if (model_errors != errs_before + 1) fail($sformatf("%s: illegal model not rejected", name));
      if (seen_cfg[0].size() != 0) fail($sformatf("%s: bad model handed off layers", name));
      if (det_starts.size() != 0) fail($sformatf("%s: bad model started detection", name));
    end
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  task automatic test_geometry();
    // Every input level, with ring backpressure
    for (int index = 0; index < 32; index++) begin
      int ly0 = (index >> 3) & 3;
      int lx0 = (index >> 1) & 3;
      model_t md = base_model(ly0, lx0, 12);
      ready_percent = (index & 1) ? 60 : 100;
      run_one($sformatf("level %0d/%0d%s", ly0, lx0, (index & 1) ? ", ring stalls" : ""), md, 0, 1);
    end
    ready_percent = 100;
  endtask

  // Descriptor cases: a legal base model with one change each
  localparam int CHECK_CASES = 34;

  function automatic void check_case(int index, output model_t md, output string name,
                                     output bit ok);
    model_t good = base_model(1, 1, 12);
    md = good;
    ok = 0;
    case (index)
      // Four stride-2 layers at LY0 = LX0 = 2 are legal when they fit, a fifth is not
      0, 1: begin
        md = base_model(2, 2, 10);
        md.layer[1].sy2 = 1;
        md.layer[1].sx2 = 1;
        if (index == 1) md.layer[2].sy2 = 1;
        name = (index == 0) ? "four stride-2 layers" : "five stride-2 layers";
        ok   = (index == 0);
      end
      // 20 channels of 40 words overflow a buffer, 19 fit
      2, 3: begin
        int ch = (index == 2) ? 20 : 19;
        md.ly0 = 0;
        md.lx0 = 0;
        md.layer[0].sy2 = 0;
        md.layer[0].sx2 = 0;
        md.layer[0].out_ch = ch;
        md.layer[1].in_ch = ch;
        md.layer[1].out_ch = ch;
        md.layer[2].in_ch = ch;
        name = (index == 2) ? "capacity overflow" : "capacity exact";
        ok = (index == 3);
      end
      4: begin
        md.magic = 32'h4B575655;
        name = "magic";
      end
      5: begin
        md.n_classes = 17;
        name = "classes";
      end
      6: begin
        md.ly0 = 4;
        name   = "level";
      end
      7: begin
        md.image_bytes = 16380;
        md.loaded = 16380;
        name = "image size";
      end
      8: begin
        md.image_bytes = 160;
        md.loaded = 160;
        name = "table past image";
      end
      9: begin
        md.layer[1].kind = 6;
        name = "kind";
      end
      10: begin
        md.layer[1].kh = 6;
        name = "kernel";
      end
      11: begin
        md.layer[1].pad_x = 5;
        name = "pad";
      end
      12: begin
        md.layer[1].clamp = 3;
        name = "clamp";
      end
      13: begin
        md.layer[2].kh = 3;
        name = "pointwise kernel";
      end
      14: begin
        md.layer[1].out_ch = 9;
        md.layer[2].in_ch = 9;
        name = "depthwise channels";
      end
      15: begin
        md.layer[2].in_ch = 7;
        name = "channel chain";
      end
      16: begin
        md.layer[3].kind = 5;
        name = "FC on a plane";
      end
      17: begin
        md.layer[4].kind = 2;
        name = "last layer kind";
      end
      18: begin
        md.layer[4].out_ch = 11;
        name = "last layer classes";
      end
      19: begin
        md.layer[4].w_offset = 4112;
        name = "FC alignment";
      end
      20: begin
        md.layer[4].w_bytes = 511;
        name = "FC area";
      end
      21: begin
        md.layer[2].p_offset = 16256;
        name = "parameter range";
      end
      22: begin
        md.layer[2].p_offset = 16248;
        name = "parameter range edge";
        ok = 1;
      end
      23: begin
        md.layer[2].p_offset = 8324;
        name = "parameter alignment";
      end
      24: begin
        md.layer[1].w_offset = 16316;
        name = "weight range edge";
        ok = 1;
      end
      25: begin
        md.layer[1].w_offset = 16317;
        name = "weight range";
      end
      // RELU6_MAX at most 127 whatever the clamp
      26: begin
        md.layer[1].relu6 = 127;
        md.layer[0].relu6 = 127;
        name = "RELU6_MAX 127";
        ok = 1;
      end
      27: begin
        md.layer[2].relu6 = 128;
        name = "RELU6_MAX 128 without ReLU6";
      end
      28: begin
        md.layer[0].relu6 = 255;
        name = "RELU6_MAX 255";
      end
      // IMAGE_BYTES against the loaded size
      29: begin
        md.loaded = 16392;
        name = "image smaller than the load";
      end
      30: begin
        md.loaded = 16376;
        name = "image larger than the load";
      end
      31: begin
        md.image_bytes = 32768;
        md.loaded = 32768;
        name = "32768-byte image";
        ok = 1;
      end
      32: begin
        md.loaded = 32768;
        name = "image of half the load";
      end
      // Last, because the bind tests run model 0 from the image it leaves
      default: begin
        md.layer[3].sy2 = 1;
        name = "stride on GAP";
      end
    endcase
  endfunction

  task automatic test_checks();
    for (int index = 0; index < CHECK_CASES; index++) begin
      model_t md;
      string name;
      bit ok;
      config_t unused_cfg[32];
      check_case(index, md, name, ok);
      if (reference(md, unused_cfg) != ok) fail($sformatf("%s: reference disagrees", name));
      run_one(name, md, 0, ok);
    end
  endtask

  task automatic test_binds();
    model_t a = base_model(1, 1, 12);
    model_t b = base_model(0, 1, 4);
    int errs;

    // Model 1 bound from slot 2 at hop >= next_hop + 2
    load_slot(2, b);
    dma_slot_valid[2] = 1'b1;
    send_bind(1, 2, 1, next_hop + 1);
    if (sched_pending != 2'b10 || !sched_slot_busy[2]) fail("pending bind not shown");
    clear_capture();
    send_frame();
    wait_hop_end();
    if (sched_bound[1]) fail("bind applied before its hop");
    clear_capture();
    send_frame();
    wait_hop_end();
    if (!sched_bound[1] || sched_model_slot[3:2] != 2 || clears[1] != 1)
      fail("bind not applied at its hop");
    if (sched_pending != 2'b00) fail("pending bind not removed");
    check_configs("model 1 after bind", 1, b);
    check_copy("model 1 after bind", 2, 1, b.ly0, b.lx0);
    check_copy("model 0 beside model 1", 0, 0, 1, 1);

    // Due bind to a slot that became invalid: dropped, old slot kept
    errs = bind_errors;
    send_bind(1, 1, 0, 0);
    dma_slot_valid[1] = 1'b0;
    send_frame();
    wait_hop_end();
    if (bind_errors != errs + 1 || sched_model_slot[3:2] != 2 || sched_pending[1])
      fail("invalid due bind not dropped");

    // Bind arriving in the frame's own cycle waits for the next hop
    @(negedge clk);
    while (sched_copy_hold) @(negedge clk);
    mel_frame_valid = 1'b1;
    mel_frame_hop   = next_hop;
    ring_at_start   = ring;
    reg_bind_valid  = 1'b1;
    reg_bind_model  = 1'b1;
    reg_bind_slot   = 2'd3;
    reg_bind_at_hop = 0;
    @(negedge clk);
    reg_bind_valid = 1'b0;
    @(negedge clk);
    mel_frame_valid = 1'b0;
    next_hop++;
    wait_hop_end();
    if (!sched_bound[1] || !sched_pending[1]) fail("bind in the frame cycle was applied");
    send_frame();
    wait_hop_end();
    if (sched_bound[1] || sched_model_slot[3:2] != 3) fail("unbind not applied");

    // A bad model 0 does not stop model 1
    load_slot(2, b);
    send_bind(1, 2, 0, 0);
    send_frame();
    wait_hop_end();
    a.layer[1].kh = 7;
    load_slot(0, a);
    errs = model_errors;
    clear_capture();
    send_frame();
    wait_hop_end();
    if (model_errors != errs + 1 || seen_cfg[0].size() != 0) fail("bad model 0 not aborted");
    check_configs("model 1 beside a bad model 0", 1, b);
    check_copy("model 1 beside a bad model 0", 2, 0, b.ly0, b.lx0);
    if (det_starts.size() != 1 || det_starts[0] != 1) fail("model 1 detection missing");
  endtask

  task automatic test_overrun();
    model_t a = base_model(1, 1, 12);
    int overruns_before = overruns;
    load_slot(0, a);
    load_slot(2, base_model(0, 0, 6));
    dma_slot_valid[2] = 1'b1;
    send_bind(1, 2, 1, 0);
    send_frame();
    wait_hop_end();

    // Both models run; an unbind of model 1 arrives during the hop
    clear_capture();
    send_frame();
    send_bind(1, 3, 0, 0);
    while (sched_copy_hold) @(posedge clk);
    if (!sched_busy) fail("hop already over before the overrun");
    send_frame(1);
    wait_hop_end();
    if (overruns != overruns_before + 1) fail("overrun not counted");
    if (!sched_bound[1] || !sched_pending[1]) fail("bind applied at an overrun");
    if (det_starts.size() != 2) fail("overrun disturbed the running hop");
    check_configs("hop with an overrun", 1, base_model(0, 0, 6));
    send_frame();
    wait_hop_end();
    if (sched_bound[1]) fail("bind not applied after the overrun");
  endtask

  // Deep models with a slow drain and layers that read nothing, so tv_loop
  // runs up to two layers ahead of tv_post
  function automatic model_t deep_model();
    model_t base = base_model(0, 1, 9);
    model_t deep = base;
    deep.n_layers = 10;
    for (int k = 2; k < 8; k++) begin
      deep.layer[k] = deep.layer[2];
      deep.layer[k].in_ch = 8;
      deep.layer[k].out_ch = (k == 7) ? 16 : 8;
    end
    deep.layer[8] = base.layer[3];
    deep.layer[9] = base.layer[4];
    for (int k = 0; k < 10; k++) deep.layer[k].p_offset = 8192 + 256 * k;
    return deep;
  endfunction

  task automatic test_overlap();
    model_t deep = deep_model();
    for (int round = 0; round < 6; round++) begin
      no_wait_percent = (round < 4) ? 40 : 0;
      post_slow = (round & 1) ? 12 : 0;
      loop_percent = (round == 5) ? 100 : 50;
      post_percent = (round == 5) ? 100 : 50;
      run_one($sformatf("overlap round %0d", round), deep, 0, 1);
    end
    no_wait_percent = 0;
    post_slow = 0;
    loop_percent = 50;
    post_percent = 50;
    $display("overlap: %0d early handoffs, %0d early starts, %0d starts two layers ahead",
             overlap_handoffs, overlap_starts, lagging_starts);
    $display(
        "overlap: %0d reads on the tile watermark, %0d cycles layer 0 waited, %0d cycles FC waited",
        tile_reads, wm_low_reads, vector_waits);
    if (overlap_handoffs == 0 || overlap_starts == 0 || lagging_starts == 0)
      fail("no layer overlapped the previous drain");
    if (tile_reads == 0) fail("no read went on the tile watermark");
    if (wm_low_reads == 0) fail("layer 0 never waited for the copy");
    if (vector_waits == 0) fail("no vector input waited for its producer");
  endtask

  // Layers handed off by a model that stopped at a stream error
  task automatic check_prefix(string name, int model, model_t md, int count);
    config_t expect_cfg[32];
    void'(reference(md, expect_cfg));
    if (seen_cfg[model].size() != count) begin
      fail($sformatf(
           "%s: model %0d handed off %0d layers, expected %0d",
           name,
           model,
           seen_cfg[model].size(),
           count
           ));
      return;
    end
    for (int k = 0; k < count; k++)
      if (seen_cfg[model][k] != expect_cfg[k])
        fail($sformatf("%s: model %0d layer %0d config differs", name, model, k));
  endtask

  // One hop with a stream failure plan per model (-1 for none). Model 0 runs
  // from slot 0 on channel 0, and model 1, when bound, from slot 2 on channel 1.
  task automatic run_stream_hop(string name, model_t m0, model_t m1, bit both, int fail0,
                                int fail1);
    int errs_before = model_errors;
    int hops_before = hop_done_count;
    int expect_cycles;
    clear_capture();
    load_slot(0, m0);
    if (both) load_slot(2, m1);
    fail_plan = '{fail0, fail1};
    send_frame();
    wait_hop_end();
    fail_plan = '{-1, -1};
    if (hop_done_count != hops_before + 1) fail($sformatf("%s: no hop done", name));
    if (model_errors != errs_before) fail($sformatf("%s: MODEL_BAD raised", name));
    if (sched_copy_hold) fail($sformatf("%s: copy hold still high after the hop", name));
    for (int m = 0; m < (both ? 2 : 1); m++) begin
      model_t md = m ? m1 : m0;
      int plan = m ? fail1 : fail0;
      int starts = 0;
      foreach (det_starts[i]) if (det_starts[i] == m) starts++;
      if (plan >= 0) begin
        check_prefix(name, m, md, plan + 1);
        if (stream_pulses[m] != 1)
          fail($sformatf("%s: %0d STREAM_BAD pulses for model %0d", name, stream_pulses[m], m));
        if (starts != 0) fail($sformatf("%s: decision started for failed model %0d", name, m));
      end else begin
        check_configs(name, m, md);
        if (stream_pulses[m] != 0) fail($sformatf("%s: STREAM_BAD for good model %0d", name, m));
        if (starts != 1) fail($sformatf("%s: %0d decisions for model %0d", name, starts, m));
      end
      check_copy(name, m ? 2 : 0, m, md.ly0, md.lx0);
    end
    if (det_starts.size() == 2 && det_starts[0] != 0) fail($sformatf("%s: decision order", name));

    // PERF_HOP_CYCLES takes c when the hop made no decision
    if (det_starts.size() != 0) expect_cycles = int'((det_done_time - ack_time) / 2.604);
    else expect_cycles = int'((hop_done_time - ack_time) / 2.604) - 1;
    if (sched_hop_cycles != expect_cycles)
      fail($sformatf("%s: hop cycles %0d, expected %0d", name, sched_hop_cycles, expect_cycles));
    $display("%s: %0d and %0d layers handed off, %0d decisions, hop %0d cycles", name,
             seen_cfg[0].size(), seen_cfg[1].size(), det_starts.size(), sched_hop_cycles);
  endtask

  task automatic test_streams();
    model_t a = base_model(1, 1, 12);
    model_t b = base_model(0, 1, 4);
    model_t deep = deep_model();

    // First layer, model 0 alone, each report timing
    for (int mode = 0; mode < 3; mode++) begin
      stream_mode = mode;
      run_stream_hop($sformatf("stream error in layer 0, timing %0d", mode), a, b, 0, 0, -1);
    end

    // Middle layers of a deep model with a slow drain, so that an early
    // report lands while the layer before is still being written
    post_slow = 12;
    for (int round = 0; round < 8; round++) begin
      stream_mode = (round < 4) ? 0 : -1;
      run_stream_hop($sformatf("stream error in layer %0d, round %0d", 3 + round % 5, round), deep,
                     b, 0, 3 + round % 5, -1);
    end
    post_slow   = 0;
    stream_mode = -1;
    run_stream_hop("no stream error after failed hops", deep, b, 0, -1, -1);

    // Bind model 1 from slot 2 on channel 1
    load_slot(2, b);
    dma_slot_valid[2] = 1'b1;
    send_bind(1, 2, 1, 0);
    run_stream_hop("model 1 bound", a, b, 1, -1, -1);
    if (!sched_bound[1]) fail("model 1 not bound for the stream tests");

    // Last stream layer of model 0 while model 1 waits
    for (int mode = 0; mode < 3; mode++) begin
      stream_mode = mode;
      run_stream_hop($sformatf("stream error in the last stream layer, timing %0d", mode), a, b, 1,
                     2, -1);
    end
    stream_mode = -1;
    post_slow   = 12;
    run_stream_hop("stream error in deep model 0 while model 1 waits", deep, b, 1, 7, -1);
    post_slow = 0;

    // Model 1 alone fails, then both models in one hop
    run_stream_hop("stream error in model 1", a, b, 1, -1, 1);
    run_stream_hop("stream errors in both models", a, b, 1, 1, 0);
    run_stream_hop("stream errors in both deep and small model", deep, b, 1, 5, 2);

    // Two hops in a row fail the same way, then a good hop
    for (int hop = 0; hop < 2; hop++) begin
      run_stream_hop($sformatf("repeated stream error, hop %0d", hop), a, b, 1, 1, -1);
      run_stream_hop($sformatf("repeated stream errors in both, hop %0d", hop), a, b, 1, 0, 2);
    end
    run_stream_hop("both models good after stream errors", a, b, 1, -1, -1);

    $display(
        "stream errors: %0d, %0d while the previous layer drained, %0d before and %0d after their own layer was written, %0d with model 1 waiting",
        stream_errors_total, errors_in_drain, errors_before_own_drain, errors_after_own_drain,
        errors_waiting_model);
    if (errors_in_drain == 0) fail("no stream error landed while the previous layer drained");
    if (errors_before_own_drain == 0 || errors_after_own_drain == 0)
      fail("stream errors did not land on both sides of their own layer's drain");
    if (errors_waiting_model == 0) fail("no stream error of model 0 with model 1 waiting");
  endtask

  // The builder gates tv_loop, one mask per tile, and begins its layers
  // ahead of tv_loop, behind it, or either at random, in both models
  task automatic test_builder();
    model_t a = base_model(1, 1, 12);
    model_t b = base_model(0, 1, 4);
    model_t deep = deep_model();
    build_gates = 1;
    for (int round = 0; round < 10; round++) begin
      build_mode = (round < 4) ? round % 2 : -1;
      post_slow = (round % 3 == 1) ? 12 : 0;
      no_wait_percent = (round >= 8) ? 40 : 0;
      run_stream_hop($sformatf("builder round %0d", round), (round & 1) ? deep : a,
                     (round & 2) ? deep : b, 1, -1, -1);
    end
    build_mode = -1;
    post_slow  = 12;
    run_stream_hop("builder on a model that stops", deep, b, 1, 4, -1);
    run_stream_hop("builder on a model 1 that stops", a, deep, 1, -1, 6);
    post_slow = 0;
    no_wait_percent = 0;
    build_gates = 0;
    $display("builder: %0d layers begun ahead of tv_loop and %0d behind, %0d in model 1",
             build_ahead, build_behind, build_model1);
    $display(
        "builder: %0d masks on the tile watermark, %0d cycles waiting for the copy, %0d for a vector, %0d restarts",
        build_tile_reads, build_copy_waits, build_vector_waits, build_restarts);
    if (build_ahead == 0 || build_behind == 0) fail("builder not both ahead of and behind tv_loop");
    if (build_tile_reads == 0) fail("no mask went on the builder tile watermark");
    if (build_copy_waits == 0) fail("builder never waited for the copy");
    if (build_vector_waits == 0) fail("builder never waited for a vector producer");
    if (build_model1 == 0) fail("builder never ran in model 1");
    if (build_restarts == 0) fail("builder watermark never restarted between models");
  endtask

  // ------------------------------------------------------------------
  // Streaming models
  // ------------------------------------------------------------------
  // A small causal network (strided conv, depthwise, pointwise, GAPOOL,
  // TPOOL of 4 and FC) with its rings alternating buffers from buffer 0.
  // At LY0 = 2 the three convolutions write two tiles each.
  function automatic model_t stream_model(int warmup, int ly0 = 1);
    model_t md = base_model(ly0, 0, 4);
    md.stream = 1;
    md.warmup = warmup;
    md.n_layers = 6;
    md.layer[0].sx2 = 1;
    md.layer[0].pad_x = 2;
    md.layer[1].pad_x = 2;
    md.layer[5] = md.layer[4];
    md.layer[4] = md.layer[3];
    md.layer[4].kind = 6;
    md.layer[4].p_offset = 8704;
    md.ring[0] = '{
        base: 0,
        rbuf: 0,
        bitmap: 0,
        depth: 3,
        words: 1,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[1] = '{
        base: 0,
        rbuf: 1,
        bitmap: 0,
        depth: 3,
        words: 3,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[2] = '{
        base: 3,
        rbuf: 0,
        bitmap: 0,
        depth: 1,
        words: 3,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[3] = '{
        base: 9,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 5,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[4] = '{
        base: 6,
        rbuf: 0,
        bitmap: 0,
        depth: 4,
        words: 1,
        tpool_n: 4,
        out_base: 0,
        out_buf: 0
    };
    md.ring[5] = '{
        base: 14,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 10,
        out_buf: 0
    };
    md.foot0 = 11;
    md.foot1 = 15;
    return md;
  endfunction

  // W_step of layer k: the words of one input step in its ring
  function automatic int step_words_of(model_t md, int k);
    int r0 = 40 >> md.ly0;
    int ly = md.ly0;
    bit vec = 0;
    for (int i = 0; i < k; i++) begin
      bit out_vec = (md.layer[i].kind >= 4);
      if (!out_vec) ly -= md.layer[i].sy2;
      vec = out_vec;
    end
    return vec ? ceil_div(md.layer[k].in_ch, 64) : ceil_div((1 << ly) * md.layer[k].in_ch * r0, 64);
  endfunction

  // Streaming copies checked with a bitmap word, by the frame's zero bit
  int bitmap_zero_copies = 0;
  int bitmap_live_copies = 0;

  // Reference stream state per position, written from the run rule
  int st_wp[2][32];
  int st_steps[2][32];
  int st_phase[2][32];
  int st_hops[2];
  ring_cfg_t expect_ring[$];

  // GRU hand-offs expected with h_live 0 and 1, and runs of an FC that is not
  // the last layer
  int gru_runs[2] = '{0, 0};
  int inner_fc_runs = 0;
  int inner_fc_rests = 0;

  task automatic stream_restart(int p);
    for (int k = 0; k < 32; k++) begin
      st_wp[p][k] = 0;
      st_steps[p][k] = 0;
      st_phase[p][k] = 0;
    end
    st_hops[p] = 0;
  endtask

  // Expected hand-offs, copy word and decision of one hop of position p
  task automatic stream_hop_expect(model_t md, int p, output int copy_word, output int decided,
                                   output int warm);
    int region[2];
    int step_in = 1;
    int ly = md.ly0;
    bit vec = 0;
    region[0] = p ? 768 - md.foot0 : 0;
    region[1] = p ? 768 - md.foot1 : 0;
    expect_ring.delete();
    decided = 0;
    warm = 0;
    copy_word = region[md.ring[0].rbuf] + md.ring[0].base + st_wp[p][0] * md.ring[0].words;
    for (int k = 0; k < md.n_layers; k++) begin
      layer_t d = md.layer[k];
      ring_t r = md.ring[k];
      int abs_base = region[r.rbuf] + r.base;
      int newest, run, out_ly;
      bit out_vec;
      if (step_in) begin
        newest = st_wp[p][k];
        st_wp[p][k] = (st_wp[p][k] + 1) % r.depth;
        if (st_steps[p][k] < r.depth) st_steps[p][k]++;
      end else begin
        newest = (st_wp[p][k] + r.depth - 1) % r.depth;
      end
      if (d.kind == 5 && k == md.n_layers - 1) run = (st_steps[p][k] >= 1);
      else run = step_in && !(d.sx2 && st_phase[p][k]);
      if (step_in && d.sx2) st_phase[p][k] ^= 1;
      out_vec = (d.kind >= 4);
      out_ly  = out_vec ? ly : ly - d.sy2;
      if (run) begin
        ring_cfg_t e;
        e.stream = 1;
        e.kind = d.kind;
        e.in_buf = r.rbuf;
        e.in_words = vec ? ceil_div(d.in_ch, 64) : (1 << ly);
        e.out_words = out_vec ? ceil_div(d.out_ch, 64) : (1 << out_ly);
        e.in_base = abs_base + newest * r.words;
        if (k == md.n_layers - 1) e.out_base = region[r.out_buf] + r.out_base;
        else
          e.out_base = region[md.ring[k+1].rbuf] + md.ring[k+1].base +
              st_wp[p][k+1] * md.ring[k+1].words;
        e.tap_base = '0;
        e.tap_live = '0;
        for (int kx = 0; kx < d.kw; kx++) begin
          int dd = d.kw - 1 - kx;
          if (dd < r.depth)
            e.tap_base[kx*10+:10] = abs_base + ((newest - dd + r.depth) % r.depth) * r.words;
          e.tap_live[kx] = (dd < st_steps[p][k]);
        end
        e.slot = newest;
        e.depth = r.depth;
        e.words = r.words;
        e.steps = st_steps[p][k];
        e.top = abs_base + (r.depth - 1) * r.words;
        e.tpool_n = r.tpool_n;
        e.last = (k == md.n_layers - 1);
        e.first = (k == 0);
        e.in_bitmap = r.bitmap;
        e.out_bitmap = e.last ? 0 : md.ring[k+1].bitmap;
        e.step_words = step_words_of(md, k);
        e.w8 = md.w8[k];
        e.clamp = d.clamp;
        e.in_ch = d.in_ch;
        e.out_ch = d.out_ch;
        e.p_offset = d.p_offset;
        e.out_vec = out_vec;
        e.h_base = 0;
        e.h_live = 0;
        if (d.kind == 7) begin
          ring_t o = md.ring[k+1];
          e.h_base = region[o.rbuf] + o.base + ((st_wp[p][k+1] + o.depth - 1) % o.depth) * o.words;
          e.h_live = (st_steps[p][k+1] >= 1);
          gru_runs[e.h_live]++;
        end
        if (d.kind == 5 && k < md.n_layers - 1) inner_fc_runs++;
        expect_ring.push_back(e);
        if (e.last) begin
          decided = 1;
          warm = (st_hops[p] < md.warmup);
        end
      end
      if (d.kind == 5 && k < md.n_layers - 1 && !run) inner_fc_rests++;
      step_in = run;
      ly = out_ly;
      vec = out_vec;
    end
    if (st_hops[p] < 65535) st_hops[p]++;
  endtask

  // One streaming hop of position p against the reference
  task automatic check_stream_hop(string name, int p, model_t md, int slot, int chan);
    int copy_word, decided, warm, seen_decisions, seen_warm;
    logic [511:0] line = '0;
    int r0 = 40 >> md.ly0;
    stream_hop_expect(md, p, copy_word, decided, warm);
    if (seen_ring[p].size() != expect_ring.size()) begin
      fail($sformatf(
           "%s: %0d layers handed off, expected %0d", name, seen_ring[p].size(), expect_ring.size()
           ));
    end else begin
      for (int i = 0; i < expect_ring.size(); i++) begin
        ring_cfg_t s = seen_ring[p][i];
        ring_cfg_t e = expect_ring[i];
        if (s != e)
          fail($sformatf(
               "%s: hand-off %0d kind %0d differs: in %0d/%0d out %0d/%0d slot %0d/%0d steps %0d/%0d taps %h/%h live %b/%b top %0d/%0d words %0d,%0d/%0d,%0d bitmaps %0d,%0d/%0d,%0d step %0d/%0d first %0d/%0d w8 %0d/%0d h %0d,%0d/%0d,%0d clamp %0d/%0d",
               name,
               i,
               e.kind,
               s.in_base,
               e.in_base,
               s.out_base,
               e.out_base,
               s.slot,
               e.slot,
               s.steps,
               e.steps,
               s.tap_base,
               e.tap_base,
               s.tap_live,
               e.tap_live,
               s.top,
               e.top,
               s.in_words,
               s.out_words,
               e.in_words,
               e.out_words,
               s.in_bitmap,
               s.out_bitmap,
               e.in_bitmap,
               e.out_bitmap,
               s.step_words,
               e.step_words,
               s.first,
               e.first,
               s.w8,
               e.w8,
               s.h_base,
               s.h_live,
               e.h_base,
               e.h_live,
               s.clamp,
               e.clamp
               ));
      end
    end

    // One word of copy, the newest frame in slot byte order, and the bitmap
    // word behind it when layer 0's ring carries one
    for (int y = 0; y < 40; y++)
      line[((y%(1<<md.ly0))*r0+(y>>md.ly0))*8+:8] = ring_at_start[chan][y][63];
    for (int w = 0; w < 768; w++) begin
      bit expected = (w == copy_word) || (md.ring[0].bitmap && w == copy_word + 1);
      if (writes_per_word[slot][w] != expected)
        fail($sformatf("%s: copy word %0d written %0d times", name, w, writes_per_word[slot][w]));
    end
    if (buffer0[slot][copy_word] !== line) fail($sformatf("%s: copy word differs", name));
    if (md.ring[0].bitmap) begin
      if (buffer0[slot][copy_word+1] !== {511'd0, line == '0})
        fail($sformatf(
             "%s: bitmap word %h for a frame %s zero",
             name,
             buffer0[slot][copy_word+1][15:0],
             (line == '0) ? "all" : "not all"
             ));
      else if (line == '0) bitmap_zero_copies++;
      else bitmap_live_copies++;
    end
    if (copy_zero_seen[slot] != int'(line == '0))
      fail($sformatf(
           "%s: sched_copy_zero %0d at the copy of a frame %s zero",
           name,
           copy_zero_seen[slot],
           (line == '0) ? "all" : "not all"
           ));

    seen_decisions = 0;
    seen_warm = 0;
    for (int i = 0; i < det_starts.size(); i++) begin
      if (det_starts[i] == p) begin
        seen_decisions++;
        seen_warm = det_warm[i];
      end
    end
    if (seen_decisions != decided || (decided && seen_warm != warm))
      fail($sformatf(
           "%s: %0d decisions (warm %0d), expected %0d (warm %0d)",
           name,
           seen_decisions,
           seen_warm,
           decided,
           warm
           ));
  endtask

  task automatic test_streaming();
    model_t a = stream_model(3);
    model_t b = stream_model(0);
    int errs;
    int clears_before[2];
    build_gates = 1;

    // Both positions unbound, then a streaming model at position 0
    send_bind(0, 3, 0, 0);
    send_bind(1, 3, 0, 0);
    send_frame();
    wait_hop_end();
    if (sched_bound != 2'b00) fail("streaming test: unbinds not applied");
    load_slot(1, a);
    dma_slot_valid = 3'b111;
    send_bind(0, 1, 1, 0);
    stream_restart(0);
    stream_restart(1);
    for (int h = 0; h < 9; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      check_stream_hop($sformatf("stream hop %0d", h), 0, a, 1, 1);
    end

    // A full model beside it does not fit, so its bind is refused
    load_slot(2, base_model(1, 1, 12));
    errs = bind_errors;
    send_bind(1, 2, 0, 0);
    clear_capture();
    send_frame();
    wait_hop_end();
    if (bind_errors != errs + 1 || sched_bound[1]) fail("full model bound beside a stream");
    check_stream_hop("stream beside a refused bind", 0, a, 1, 1);

    // A second stream fits and grows down from the last word
    load_slot(0, b);
    send_bind(1, 0, 0, 0);
    for (int h = 0; h < 5; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      if (h == 0) stream_restart(1);
      check_stream_hop($sformatf("two streams hop %0d, model 0", h), 0, a, 1, 1);
      check_stream_hop($sformatf("two streams hop %0d, model 1", h), 1, b, 0, 0);
    end
    if (!sched_bound[1]) fail("second stream not bound");

    // An overrun restarts both streams from the next hop
    clear_capture();
    send_frame();
    while (sched_copy_hold) @(posedge clk);
    if (!sched_busy) fail("streaming hop over before the overrun");
    send_frame(1);
    wait_hop_end();
    check_stream_hop("hop with an overrun, model 0", 0, a, 1, 1);
    check_stream_hop("hop with an overrun, model 1", 1, b, 0, 0);
    clears_before = clears;
    stream_restart(0);
    stream_restart(1);
    for (int h = 0; h < 3; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      check_stream_hop($sformatf("restarted hop %0d, model 0", h), 0, a, 1, 1);
      check_stream_hop($sformatf("restarted hop %0d, model 1", h), 1, b, 0, 0);
    end
    if (clears[0] != clears_before[0] + 1 || clears[1] != clears_before[1] + 1)
      fail("restart did not clear the detector once per model");

    // A small full model beside the stream starts at the stream's footprint
    begin
      model_t full = base_model(1, 1, 12);
      full.foot0 = 700;
      full.foot1 = 700;
      load_slot(0, full);
      send_bind(1, 0, 0, 0);
      stream_restart(1);
      for (int h = 0; h < 2; h++) begin
        clear_capture();
        send_frame();
        wait_hop_end();
        check_stream_hop($sformatf("stream beside a full model, hop %0d", h), 0, a, 1, 1);
        check_configs($sformatf("full model beside a stream, hop %0d", h), 1, full);
        for (int i = 0; i < seen_ring[1].size(); i++) begin
          ring_cfg_t r = seen_ring[1][i];
          int in_base = r.in_buf ? a.foot1 : a.foot0;
          int out_base = r.in_buf ? a.foot0 : a.foot1;
          if (r.stream != 0 || r.in_base != in_base || r.out_base != out_base || r.tap_base != 0 ||
              r.tap_live != 0 || r.depth != 0 || r.steps != 0)
            fail($sformatf(
                 "full model beside a stream: layer %0d bases %0d/%0d", i, r.in_base, r.out_base));
        end
        for (int w = 0; w < 768; w++) begin
          bit in_plane = (w >= a.foot0) && (w < a.foot0 + 40);
          if (writes_per_word[0][w] != in_plane)
            fail($sformatf(
                 "full copy beside a stream: word %0d written %0d times", w, writes_per_word[0][w]
                 ));
          else if (in_plane && buffer0[0][w] !== expected_word(0, 1, 1, w - a.foot0))
            fail($sformatf("full copy beside a stream: word %0d differs", w));
        end
      end
    end

    // A stream with two-tile layers beside the first, so that the builder
    // and tv_loop meet a producer that is half written
    begin
      model_t c = stream_model(0, 2);
      load_slot(0, c);
      send_bind(1, 0, 0, 0);
      stream_restart(1);
      post_slow = 12;
      for (int h = 0; h < 8; h++) begin
        clear_capture();
        send_frame();
        wait_hop_end();
        check_stream_hop($sformatf("two-tile stream, hop %0d, model 0", h), 0, a, 1, 1);
        check_stream_hop($sformatf("two-tile stream, hop %0d, model 1", h), 1, c, 0, 0);
      end
      post_slow = 0;
    end
    build_gates = 0;
    $display("builder: %0d streaming layers begun, %0d cycles on a half-written stream producer",
             build_stream, build_barrier);
    if (build_stream == 0) fail("builder never began a streaming layer");
    if (build_barrier == 0) fail("builder never met a half-written streaming producer");
  endtask

  // Streaming layer rules, one broken rule per case
  function automatic model_t stream_bad_case(int index, output string name);
    model_t md = stream_model(0);
    case (index)
      0: begin
        name   = "stream with LX0 = 1";
        md.lx0 = 1;
      end
      1: begin
        name = "full model with FOOT0 of 769";
        md = base_model(1, 1, 12);
        md.foot0 = 769;
      end
      2: begin
        name = "layer 0 ring in buffer 1";
        for (int k = 0; k < 6; k++) md.ring[k].rbuf ^= 1;
        md.ring[5].out_buf ^= 1;
        {md.foot0, md.foot1} = {md.foot1, md.foot0};
      end
      3: begin
        name = "depthwise PAD_X not KW - 1";
        md.layer[1].pad_x = 1;
      end
      4: begin
        name = "ring shallower than KW";
        md.ring[1].depth = 2;
      end
      5: begin
        name = "slot smaller than the step";
        md.ring[1].words = 2;
      end
      6: begin
        name = "ring in its producer's buffer";
        md.ring[2].rbuf = 1;
        md.ring[2].base = 9;
      end
      7: begin
        name = "ring below the running end";
        md.ring[2].base = 2;
      end
      8: begin
        name = "ring past the footprint";
        md.foot1 = 14;
      end
      9: begin
        name = "TPOOL deeper than its ring";
        md.ring[4].tpool_n = 5;
      end
      10: begin
        name = "TPOOL of 0 steps";
        md.ring[4].tpool_n = 0;
      end
      11: begin
        name = "ring depth 65";
        md.ring[4].depth = 65;
        md.ring[4].base = 6;
        md.foot0 = 768;
        md.ring[5].out_base = 100;
      end
      12: begin
        name = "output word in the last ring's buffer";
        md.ring[5].out_buf = 1;
        md.ring[5].out_base = 15;
        md.foot1 = 16;
      end
      13: begin
        name = "TPOOL with a stride";
        md.layer[4].sy2 = 1;
      end
      default: begin
        name = "TPOOL in a full model";
        md = base_model(1, 1, 12);
        md.layer[3].kind = 6;
      end
    endcase
    return md;
  endfunction

  task automatic test_stream_checks();
    int errs;
    int clears_before;
    string name;
    model_t md;
    send_bind(1, 3, 0, 0);
    for (int index = 0; index <= 14; index++) begin
      md = stream_bad_case(index, name);
      load_slot(2, md);
      send_bind(0, 2, 1, 0);
      errs = model_errors;
      clears_before = clears[0];
      for (int h = 0; h < 2; h++) begin
        clear_capture();
        send_frame();
        wait_hop_end();
        if (seen_cfg[0].size() != 0 || det_starts.size() != 0)
          fail($sformatf("%s: bad model ran", name));
      end
      if (model_errors != errs + 2) fail($sformatf("%s: MODEL_BAD not raised in each hop", name));
      // The bind clears once, and a bad stream restarts from the next hop
      if (clears[0] != clears_before + (md.stream ? 2 : 1))
        fail($sformatf("%s: %0d detector clears", name, clears[0] - clears_before));
      send_bind(0, 3, 0, 0);
      send_frame();
      wait_hop_end();
    end

    // The good network still passes after a long series of bad ones
    load_slot(2, stream_model(0));
    send_bind(0, 2, 1, 0);
    stream_restart(0);
    for (int h = 0; h < 3; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      check_stream_hop($sformatf("stream after bad models, hop %0d", h), 0, stream_model(0), 2, 1);
    end
  endtask

  // ------------------------------------------------------------------
  // Ring bitmaps
  // ------------------------------------------------------------------
  // The small causal network with RING_BITMAP on its three convolutions and
  // each of their slots one word longer, laid out again from word 0
  function automatic model_t stream_bitmap_model(int warmup);
    model_t md = stream_model(warmup);
    md.ring[0] = '{
        base: 0,
        rbuf: 0,
        bitmap: 1,
        depth: 3,
        words: 2,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[1] = '{
        base: 0,
        rbuf: 1,
        bitmap: 1,
        depth: 3,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[2] = '{
        base: 6,
        rbuf: 0,
        bitmap: 1,
        depth: 1,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[3] = '{
        base: 12,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 5,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[4] = '{
        base: 10,
        rbuf: 0,
        bitmap: 0,
        depth: 4,
        words: 1,
        tpool_n: 4,
        out_base: 0,
        out_buf: 0
    };
    md.ring[5] = '{
        base: 17,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 14,
        out_buf: 0
    };
    md.foot0 = 15;
    md.foot1 = 18;
    return md;
  endfunction

  // A ten-layer version with three depthwise blocks, so that its layer 6
  // carries a bitmap where the six-layer network has no layer
  function automatic model_t stream_bitmap_deep_model(int warmup);
    model_t six = stream_model(warmup);
    model_t md = six;
    md.n_layers = 10;
    md.layer[3] = six.layer[1];
    md.layer[5] = six.layer[1];
    md.layer[2] = md.layer[6];
    md.layer[4] = md.layer[6];
    md.layer[6] = six.layer[2];
    md.layer[7] = six.layer[3];
    md.layer[8] = six.layer[4];
    md.layer[9] = six.layer[5];
    md.ring[0] = '{
        base: 0,
        rbuf: 0,
        bitmap: 1,
        depth: 3,
        words: 2,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[1] = '{
        base: 0,
        rbuf: 1,
        bitmap: 1,
        depth: 3,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[2] = '{
        base: 6,
        rbuf: 0,
        bitmap: 1,
        depth: 1,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[3] = '{
        base: 12,
        rbuf: 1,
        bitmap: 1,
        depth: 3,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[4] = '{
        base: 10,
        rbuf: 0,
        bitmap: 1,
        depth: 1,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[5] = '{
        base: 24,
        rbuf: 1,
        bitmap: 1,
        depth: 3,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[6] = '{
        base: 14,
        rbuf: 0,
        bitmap: 1,
        depth: 1,
        words: 4,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[7] = '{
        base: 36,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 5,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[8] = '{
        base: 18,
        rbuf: 0,
        bitmap: 0,
        depth: 4,
        words: 1,
        tpool_n: 4,
        out_base: 0,
        out_buf: 0
    };
    md.ring[9] = '{
        base: 41,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 22,
        out_buf: 0
    };
    md.foot0 = 23;
    md.foot1 = 42;
    return md;
  endfunction

  // The two bitmap rules: RING_BITMAP only on a convolution, and then a slot
  // of at least W_step + 1 words; otherwise a slot of at least W_step. A
  // full-recompute model is not looked at. Images passed here are legal in
  // every other respect.
  function automatic bit bitmap_rules_ok(model_t md);
    if (!md.stream) return 1;
    for (int k = 0; k < md.n_layers; k++) begin
      if (md.ring[k].bitmap && md.layer[k].kind > 2) return 0;
      if (md.ring[k].words < step_words_of(md, k) + md.ring[k].bitmap) return 0;
    end
    return 1;
  endfunction

  // Bitmap image cases, each with the verdict it is meant to have
  function automatic model_t bitmap_case(int index, output string name, output bit meant_ok);
    model_t md = stream_bitmap_model(0);
    meant_ok = 0;
    case (index)
      0: begin
        name = "RING_BITMAP on GAPOOL";
        md.ring[3].bitmap = 1;
        md.ring[3].words = 6;
        md.ring[5].base = 18;
        md.foot1 = 19;
      end
      1: begin
        name = "RING_BITMAP on TPOOL";
        md.ring[4].bitmap = 1;
        md.ring[4].words = 2;
        md.ring[5].out_base = 18;
        md.foot0 = 19;
      end
      2: begin
        name = "RING_BITMAP on every layer of a full model";
        md   = base_model(1, 1, 12);
        for (int k = 0; k < md.n_layers; k++) md.ring[k].bitmap = 1;
        meant_ok = 1;
      end
      3: begin
        name = "depthwise slot of W_step words with RING_BITMAP";
        md.ring[1].words = 3;
      end
      4: begin
        name = "depthwise slot of W_step words without RING_BITMAP";
        md.ring[1].words = 3;
        md.ring[1].bitmap = 0;
        meant_ok = 1;
      end
      5: begin
        name = "depthwise slot of W_step + 1 words with RING_BITMAP";
        meant_ok = 1;
      end
      6: begin
        name = "depthwise slot of W_step + 1 words without RING_BITMAP";
        md.ring[1].bitmap = 0;
        meant_ok = 1;
      end
      default: begin
        name = "first ring of one word with RING_BITMAP";
        md.ring[0].words = 1;
      end
    endcase
    return md;
  endfunction

  localparam int BitmapCases = 8;

  // Bitmap rule cases at position 0, against the reference function
  task automatic test_bitmap_checks();
    int errs;
    string name;
    bit meant_ok;
    model_t md;
    send_bind(1, 3, 0, 0);
    for (int index = 0; index < BitmapCases; index++) begin
      bit expect_ok;
      md = bitmap_case(index, name, meant_ok);
      expect_ok = bitmap_rules_ok(md);
      if (expect_ok != meant_ok)
        fail($sformatf(
             "%s: reference gives %0d, the case is meant to give %0d", name, expect_ok, meant_ok));
      load_slot(2, md);
      send_bind(0, 2, 1, 0);
      stream_restart(0);
      errs = model_errors;
      for (int h = 0; h < 3; h++) begin
        frame_mode = frame_mode_t'(h % 3);
        clear_capture();
        send_frame();
        wait_hop_end();
        if (!expect_ok) begin
          if (seen_cfg[0].size() != 0 || det_starts.size() != 0)
            fail($sformatf("%s: rejected model ran", name));
        end else if (md.stream) begin
          check_stream_hop($sformatf("%s, hop %0d", name, h), 0, md, 2, 1);
        end else begin
          check_configs($sformatf("%s, hop %0d", name, h), 0, md);
        end
      end
      if (model_errors != errs + (expect_ok ? 0 : 3))
        fail($sformatf(
             "%s: %0d MODEL_BAD in 3 hops, expected %0d",
             name,
             model_errors - errs,
             expect_ok ? 0 : 3
             ));
      send_bind(0, 3, 0, 0);
      send_frame();
      wait_hop_end();
    end
    frame_mode = FrameRandom;
  endtask

  // Bitmap networks of ten and six layers side by side, then the ten-layer
  // one at position 1 beside the network without bitmaps, over random,
  // silent and one-band frames. The six-layer models' last layer follows a
  // model whose layer 6 carries a bitmap, which its output ring must not.
  task automatic test_bitmap_streaming();
    model_t deep = stream_bitmap_deep_model(2);
    model_t bm = stream_bitmap_model(0);
    model_t plain = stream_model(0);
    int zero_before = bitmap_zero_copies;
    int live_before = bitmap_live_copies;
    load_slot(1, deep);
    load_slot(0, bm);
    send_bind(0, 1, 1, 0);
    send_bind(1, 0, 0, 0);
    stream_restart(0);
    stream_restart(1);
    for (int h = 0; h < 9; h++) begin
      frame_mode = frame_mode_t'(h % 3);
      clear_capture();
      send_frame();
      wait_hop_end();
      check_stream_hop($sformatf("bitmap stream hop %0d, model 0", h), 0, deep, 1, 1);
      check_stream_hop($sformatf("bitmap stream hop %0d, model 1", h), 1, bm, 0, 0);
    end

    // The bitmap network grows down from the last word
    load_slot(2, plain);
    send_bind(0, 2, 0, 0);
    send_bind(1, 1, 1, 0);
    for (int h = 0; h < 6; h++) begin
      frame_mode = frame_mode_t'((h + 1) % 3);
      clear_capture();
      send_frame();
      wait_hop_end();
      if (h == 0) begin
        stream_restart(0);
        stream_restart(1);
      end
      check_stream_hop($sformatf("swapped bitmap stream hop %0d, model 0", h), 0, plain, 2, 0);
      check_stream_hop($sformatf("swapped bitmap stream hop %0d, model 1", h), 1, deep, 1, 1);
    end
    frame_mode = FrameRandom;
    send_bind(0, 3, 0, 0);
    send_bind(1, 3, 0, 0);
    send_frame();
    wait_hop_end();
    $display("ring bitmaps: %0d copies of silent frames, %0d of live frames",
             bitmap_zero_copies - zero_before, bitmap_live_copies - live_before);
    if (bitmap_zero_copies == zero_before || bitmap_live_copies == live_before)
      fail("bitmap copies not seen with both zero bits");
  endtask


  // ------------------------------------------------------------------
  // INT8 dense mode and GRU layers
  // ------------------------------------------------------------------
  // The small causal network with its head changed to GAPOOL, an INT8 FC to
  // `mid` channels, a GRU of H units and an INT8 FC to 4 classes. The GRU's
  // output ring shares buffer 1 with its input ring and has three slots.
  // Weights and records are laid out from the specification's sizes, in a
  // 32 KB image.
  function automatic model_t gru_model(int warmup, int h = 16, int mid = 16);
    model_t md = stream_model(warmup);
    md.n_layers = 7;
    md.image_bytes = 32768;
    md.loaded = 32768;
    md.layer[4] = '{
        kind: 5,
        kh: 1,
        kw: 1,
        sy2: 0,
        sx2: 0,
        pad_y: 0,
        pad_x: 0,
        clamp: 1,
        relu6: 0,
        in_ch: 16,
        out_ch: mid,
        w_offset: 4096,
        w_bytes: 0,
        p_offset: 29696
    };
    md.layer[5] = '{
        kind: 7,
        kh: 1,
        kw: 1,
        sy2: 0,
        sx2: 0,
        pad_y: 0,
        pad_x: 0,
        clamp: 3,
        relu6: 0,
        in_ch: mid,
        out_ch: h,
        w_offset: 9216,
        w_bytes: 0,
        p_offset: 30208
    };
    md.layer[6] = '{
        kind: 5,
        kh: 1,
        kw: 1,
        sy2: 0,
        sx2: 0,
        pad_y: 0,
        pad_x: 0,
        clamp: 0,
        relu6: 0,
        in_ch: h,
        out_ch: 4,
        w_offset: 5120,
        w_bytes: 0,
        p_offset: 32256
    };
    for (int k = 4; k < 7; k++) begin
      md.w8[k] = 1;
      md.layer[k].w_bytes = int8_area(md.layer[k], md.layer[k].kind == 5);
    end
    md.ring[4] = '{
        base: 6,
        rbuf: 0,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[5] = '{
        base: 14,
        rbuf: 1,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[6] = '{
        base: 15,
        rbuf: 1,
        bitmap: 0,
        depth: 3,
        words: 1,
        tpool_n: 0,
        out_base: 7,
        out_buf: 0
    };
    md.foot0 = 8;
    md.foot1 = 18;
    return md;
  endfunction

  // The head of GAPOOL, an FC that is not the last layer, TPOOL of 4 and FC
  function automatic model_t fc_tpool_model(int warmup);
    model_t md = stream_model(warmup);
    md.n_layers = 7;
    md.layer[6] = md.layer[5];
    md.layer[5] = md.layer[4];
    md.layer[4] = md.layer[6];
    md.layer[4].out_ch = 16;
    md.layer[4].clamp = 1;
    md.layer[4].p_offset = 8832;
    md.ring[4] = '{
        base: 6,
        rbuf: 0,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 0,
        out_buf: 0
    };
    md.ring[5] = '{
        base: 14,
        rbuf: 1,
        bitmap: 0,
        depth: 4,
        words: 1,
        tpool_n: 4,
        out_base: 0,
        out_buf: 0
    };
    md.ring[6] = '{
        base: 7,
        rbuf: 0,
        bitmap: 0,
        depth: 1,
        words: 1,
        tpool_n: 0,
        out_base: 18,
        out_buf: 1
    };
    md.foot0 = 8;
    md.foot1 = 19;
    return md;
  endfunction

  // Image end of a 32,744-byte image, a multiple of 32 so that a dense area
  // can end exactly there
  localparam int GruLimit = 32736;

  // INT8 and GRU rule cases, each at its limit or one step past it, with the
  // verdict it is meant to have
  function automatic model_t gru_case(int index, output string name, output bit meant_ok);
    model_t md = gru_model(0);
    meant_ok = 0;
    case (index)
      0: begin
        name = "GRU network";
        meant_ok = 1;
      end
      1: begin
        model_t stream_gru = gru_model(0);
        name = "GRU in a full model";
        md = base_model(1, 1, 12);
        md.n_layers = 6;
        md.layer[5] = md.layer[4];
        md.layer[4] = stream_gru.layer[5];
        md.layer[4].in_ch = 16;
        md.w8[4] = 1;
        md.layer[4].w_bytes = int8_area(md.layer[4], 0);
        md.layer[4].p_offset = 12288;
      end
      2: begin
        name = "GRU of 64 units";
        md = gru_model(0, 64);
        meant_ok = 1;
      end
      3: begin
        name = "GRU of 65 units";
        md = gru_model(0, 65);
        md.ring[6].words = 2;
        md.foot1 = 21;
      end
      4: begin
        name = "W8 on a pointwise convolution";
        md.w8[2] = 1;
      end
      5: begin
        name = "W8 on GAPOOL";
        md.w8[3] = 1;
      end
      6: begin
        name = "GRU without W8";
        md.w8[5] = 0;
      end
      7: begin
        name = "CLAMP 3 on an FC";
        md.layer[4].clamp = 3;
      end
      8: begin
        name = "GRU without CLAMP 3";
        md.layer[5].clamp = 1;
      end
      9: begin
        name = "GRU as layer 0";
        md.layer[0] = md.layer[5];
        md.layer[0].in_ch = 1;
        md.layer[0].out_ch = 8;
        md.layer[0].w_bytes = int8_area(md.layer[0], 0);
      end
      10: begin
        name = "GRU with a plane input";
        md.layer[3] = md.layer[5];
        md.layer[3].out_ch = 16;
      end
      11: begin
        name = "GRU as the last layer";
        md.n_layers = 6;
        md.layer[5].out_ch = 4;
        md.layer[5].w_bytes = int8_area(md.layer[5], 0);
        md.ring[5].out_base = 7;
        md.foot1 = 15;
      end
      12: begin
        name = "GRU output ring of one slot";
        md.ring[6].depth = 1;
      end
      13: begin
        name = "GRU output ring of two slots";
        md.ring[6].depth = 2;
        meant_ok = 1;
      end
      14: begin
        name = "GRU output ring in the other buffer";
        md.ring[6] = '{
            base: 7,
            rbuf: 0,
            bitmap: 0,
            depth: 3,
            words: 1,
            tpool_n: 0,
            out_base: 15,
            out_buf: 1
        };
        md.foot0 = 10;
        md.foot1 = 16;
      end
      15: begin
        name = "GRU dense area ending at the image end";
        md.image_bytes = GruLimit + 8;
        md.loaded = GruLimit + 8;
        md.layer[5].w_offset = GruLimit - md.layer[5].w_bytes;
        meant_ok = 1;
      end
      16: begin
        name = "GRU dense area past the image end";
        md.image_bytes = GruLimit + 8;
        md.loaded = GruLimit + 8;
        md.layer[5].w_offset = GruLimit - md.layer[5].w_bytes + 32;
      end
      17: begin
        name = "GRU W_BYTES one short of its dense area";
        md.layer[5].w_bytes--;
      end
      18: begin
        name = "GRU of 33 units with blocks of 32 bytes";
        md = gru_model(0, 33);
        md.layer[5].w_bytes = 3 * (16 + 33) * 32;
      end
      19: begin
        name = "GRU of 33 units with blocks of 64 bytes";
        md = gru_model(0, 33);
        meant_ok = 1;
      end
      20: begin
        name = "GRU records ending at the image end";
        md.image_bytes = GruLimit + 8;
        md.loaded = GruLimit + 8;
        md.layer[5].p_offset = GruLimit - 32 * 16;
        meant_ok = 1;
      end
      21: begin
        name = "GRU records past the image end";
        md.image_bytes = GruLimit + 8;
        md.loaded = GruLimit + 8;
        md.layer[5].p_offset = GruLimit - 32 * 16 + 8;
      end
      22: begin
        name = "GRU with W_OFFSET not a multiple of 32";
        md.layer[5].w_offset += 8;
      end
      23: begin
        name = "GRU with padding";
        md.layer[5].pad_y = 1;
      end
      24: begin
        name = "W8 FC dense area ending at the image end";
        md.image_bytes = GruLimit + 8;
        md.loaded = GruLimit + 8;
        md.layer[6].w_offset = GruLimit - md.layer[6].w_bytes;
        meant_ok = 1;
      end
      25: begin
        name = "W8 FC dense area past the image end";
        md.image_bytes = GruLimit + 8;
        md.loaded = GruLimit + 8;
        md.layer[6].w_offset = GruLimit - md.layer[6].w_bytes + 32;
      end
      26: begin
        name = "W8 FC of 40 outputs with the INT4 dense size";
        md = gru_model(0, 16, 40);
        md.layer[4].w_bytes = 32 * 16;
      end
      27: begin
        name = "W8 FC of 40 outputs with its INT8 dense size";
        md = gru_model(0, 16, 40);
        meant_ok = 1;
      end
      28: begin
        name = "KIND 8 in a streaming model";
        md.layer[1].kind = 8;
      end
      29: begin
        name = "W8 FC in a full model";
        md = base_model(1, 1, 12);
        md.w8[4] = 1;
        meant_ok = 1;
      end
      30: begin
        name = "W8 FC of 40 outputs in a full model with the INT4 dense size";
        md = base_model(1, 1, 12);
        md.n_layers = 6;
        md.layer[5] = md.layer[4];
        md.layer[5].in_ch = 40;
        md.layer[5].w_offset = 4608;
        md.layer[5].w_bytes = 32 * 40;
        md.layer[5].p_offset = 8960;
        md.layer[4].out_ch = 40;
        md.w8[4] = 1;
      end
      default: begin
        name = "W8 on a full-model convolution";
        md = base_model(1, 1, 12);
        md.w8[0] = 1;
      end
    endcase
    return md;
  endfunction

  localparam int GruCases = 32;

  // The stream rules as far as these cases reach them: the INT8 and GRU rules
  // of the specification, and only those, on images otherwise legal
  function automatic bit gru_rules_ok(model_t md);
    config_t unused_cfg[32];
    if (!md.stream) return reference(md, unused_cfg);
    for (int k = 0; k < md.n_layers; k++) begin
      layer_t d = md.layer[k];
      bit gru = (d.kind == 7);
      bit last = (k == md.n_layers - 1);
      if (d.kind > 7) return 0;
      if ((d.clamp == 3) != gru) return 0;
      if (md.w8[k] && d.kind != 5 && !gru) return 0;
      if (k == 0 && d.kind >= 5) return 0;
      if (k > 0 && gru && md.layer[k-1].kind < 4) return 0;
      if (gru) begin
        if (!md.w8[k] || last || d.out_ch > 64 || d.pad_y != 0 || d.pad_x != 0) return 0;
        if (d.w_offset % 32 != 0 || d.w_bytes < int8_area(d, 0)) return 0;
        if (d.p_offset + 32 * d.out_ch > md.image_bytes - 8) return 0;
        if (md.ring[k+1].depth < 2 || md.ring[k+1].rbuf != md.ring[k].rbuf) return 0;
      end
      if (d.kind == 5 && md.w8[k] && d.w_bytes < int8_area(d, 1)) return 0;
      if ((d.kind == 5 || gru) && d.w_offset + d.w_bytes > md.image_bytes - 8) return 0;
      if (last && gru) return 0;
    end
    return 1;
  endfunction

  task automatic test_gru_checks();
    int errs;
    string name;
    bit meant_ok;
    model_t md;
    send_bind(1, 3, 0, 0);
    for (int index = 0; index < GruCases; index++) begin
      bit expect_ok;
      md = gru_case(index, name, meant_ok);
      expect_ok = gru_rules_ok(md);
      if (expect_ok != meant_ok)
        fail($sformatf(
             "%s: reference gives %0d, the case is meant to give %0d", name, expect_ok, meant_ok));
      load_slot(2, md);
      send_bind(0, 2, 1, 0);
      stream_restart(0);
      errs = model_errors;
      for (int h = 0; h < 3; h++) begin
        clear_capture();
        send_frame();
        wait_hop_end();
        if (!expect_ok) begin
          if (seen_cfg[0].size() != 0 || det_starts.size() != 0)
            fail($sformatf("%s: rejected model ran", name));
        end else if (md.stream) begin
          check_stream_hop($sformatf("%s, hop %0d", name, h), 0, md, 2, 1);
        end else begin
          check_configs($sformatf("%s, hop %0d", name, h), 0, md);
        end
      end
      if (model_errors != errs + (expect_ok ? 0 : 3))
        fail($sformatf(
             "%s: %0d MODEL_BAD in 3 hops, expected %0d",
             name,
             model_errors - errs,
             expect_ok ? 0 : 3
             ));
      send_bind(0, 3, 0, 0);
      send_frame();
      wait_hop_end();
    end
  endtask

  // The GRU network beside the FC and TPOOL head, then an overrun, then the
  // GRU network of 64 units at position 1, growing down from the last word,
  // and a rebind that restarts it
  task automatic test_gru_streaming();
    model_t g = gru_model(0);
    model_t t = fc_tpool_model(0);
    model_t wide = gru_model(0, 64);
    int before_live = gru_runs[1];
    int before_dead = gru_runs[0];
    int before_runs = inner_fc_runs;
    int before_rests = inner_fc_rests;
    load_slot(1, g);
    load_slot(0, t);
    send_bind(0, 1, 1, 0);
    send_bind(1, 0, 0, 0);
    stream_restart(0);
    stream_restart(1);
    for (int h = 0; h < 8; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      check_stream_hop($sformatf("GRU stream hop %0d, model 0", h), 0, g, 1, 1);
      check_stream_hop($sformatf("FC and TPOOL head hop %0d, model 1", h), 1, t, 0, 0);
    end

    // An overrun restarts both streams from the next hop
    clear_capture();
    send_frame();
    while (sched_copy_hold) @(posedge clk);
    send_frame(1);
    wait_hop_end();
    check_stream_hop("GRU hop with an overrun, model 0", 0, g, 1, 1);
    check_stream_hop("FC and TPOOL hop with an overrun, model 1", 1, t, 0, 0);
    stream_restart(0);
    stream_restart(1);
    for (int h = 0; h < 5; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      check_stream_hop($sformatf("GRU restarted hop %0d, model 0", h), 0, g, 1, 1);
      check_stream_hop($sformatf("FC and TPOOL restarted hop %0d, model 1", h), 1, t, 0, 0);
    end

    // The wide GRU at position 1
    load_slot(2, wide);
    send_bind(0, 0, 0, 0);
    send_bind(1, 2, 1, 0);
    for (int h = 0; h < 7; h++) begin
      clear_capture();
      send_frame();
      wait_hop_end();
      if (h == 0) begin
        stream_restart(0);
        stream_restart(1);
      end
      if (h == 5) stream_restart(1);
      check_stream_hop($sformatf("FC and TPOOL at position 0, hop %0d", h), 0, t, 0, 0);
      check_stream_hop($sformatf("GRU of 64 units at position 1, hop %0d", h), 1, wide, 2, 1);
      if (h == 4) send_bind(1, 2, 1, 0);
    end
    send_bind(0, 3, 0, 0);
    send_bind(1, 3, 0, 0);
    send_frame();
    wait_hop_end();
    $display("GRU hand-offs: %0d with h_live 0, %0d with h_live 1; inner FC: %0d runs, %0d rests",
             gru_runs[0] - before_dead, gru_runs[1] - before_live, inner_fc_runs - before_runs,
             inner_fc_rests - before_rests);
    if (gru_runs[0] == before_dead || gru_runs[1] == before_live)
      fail("GRU hand-offs not seen with both values of h_live");
    if (inner_fc_runs == before_runs || inner_fc_rests == before_rests)
      fail("an FC that is not the last layer never ran or never rested");
  endtask

  initial begin
    void'($urandom(32'd7411));
    if ($value$plusargs("latency=%d", ring_latency)) $display("ring latency %0d", ring_latency);
    post_tile_done = 1'b0;
    post_layer_done = 1'b0;
    loop_layer_next = 1'b0;
    loop_mb_layer_next = 1'b0;
    loop_stream_done = 1'b0;
    loop_stream_err = 1'b0;
    det_done = 1'b0;
    fork
      loop_engine();
      build_engine();
      post_engine();
      stream_engine();
      skip_flipper();
    join_none
    for (int c = 0; c < 2; c++)
    for (int y = 0; y < 40; y++) for (int x = 0; x < 64; x++) ring[c][y][x] = 8'h0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // An empty hop
    send_frame();
    wait_hop_end();
    if (hop_done_count != 1 || sched_hop_cycles > 8) fail("empty hop");

    dma_slot_valid = 3'b001;
    send_bind(0, 0, 0, 0);
    test_geometry();
    test_checks();
    test_binds();
    test_overrun();
    test_overlap();
    test_streams();
    test_builder();
    test_streaming();
    test_stream_checks();
    test_bitmap_streaming();
    test_bitmap_checks();
    test_gru_streaming();
    test_gru_checks();

    $display("skipping enable: %0d hops started with it off, %0d on, %0d flips during hops",
             skip_starts[0], skip_starts[1], skip_flips_in_hop);
    if (skip_starts[0] == 0 || skip_starts[1] == 0 || skip_flips_in_hop == 0)
      fail("skipping enable not sampled both ways or never flipped during a hop");

    $display("hops %0d, model errors %0d, bind errors %0d, overruns %0d, stream errors %0d",
             hop_done_count, model_errors, bind_errors, overruns, stream_errors_total);
    if (errors == 0) $display("PASS sched_unit");
    else $display("FAIL sched_unit (%0d errors)", errors);
    $finish;
  end

endmodule
