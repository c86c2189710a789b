// Tarvisio-KWS top-level testbench

module tb_top;

  `include "tv_regs.svh"

  // C model
  import "DPI-C" function int tvm_dpi_image_load(input int id, input string path);
  import "DPI-C" function int tvm_dpi_image_byte(input int id, input int index);
  import "DPI-C" function int tvm_dpi_image_status(input int id);
  import "DPI-C" function int tvm_dpi_image_stream_layer(input int id);
  import "DPI-C" function void tvm_dpi_image_corrupt(input int id, input int index);
  import "DPI-C" function void tvm_dpi_reset();
  import "DPI-C" function void tvm_dpi_bind(input int model, input int image, input int chan,
                                            input int at_hop);
  import "DPI-C" function void tvm_dpi_thresh(input int model, input int cls, input int on,
                                              input int off, input int refractory);
  import "DPI-C" function void tvm_dpi_det_cfg(input int value);
  import "DPI-C" function void tvm_dpi_feature(input int chan, input int band, input int hop,
                                               input int value);
  import "DPI-C" function int tvm_dpi_hop_start(input int hop);
  import "DPI-C" function void tvm_dpi_check_bound(input int rtl_bound);
  import "DPI-C" function void tvm_dpi_copy_word(input int word, input bit [511:0] data);
  import "DPI-C" function void tvm_dpi_post_write(input int buffer, input int word,
                                                  input bit [511:0] data, input longint cycle);
  import "DPI-C" function void tvm_dpi_term(
      input int eop, input int neg, input int shift, input int first, input int last,
      input int oc, input int ic, input int tap, input int empty, input int dense,
      input bit [63:0] lane_nz, input bit [63:0] lane_neg, input bit [191:0] lane_shift,
      input int h);
  import "DPI-C" function void tvm_dpi_retire(input longint cycle);
  import "DPI-C" function void tvm_dpi_logit(input int cls, input int value, input int last);
  import "DPI-C" function void tvm_dpi_det_start(input int model, input int nclass, input int hop);
  import "DPI-C" function void tvm_dpi_det_done(input int pushes, input int drops,
                                                input longint cycle);
  import "DPI-C" function void tvm_dpi_hop_end(input int stream_pulses);
  import "DPI-C" function void tvm_dpi_event_arrival(input int stored);
  import "DPI-C" function void tvm_dpi_event_pop_pulse();
  import "DPI-C" function int tvm_dpi_event_peek(output int hop, output int info);
  import "DPI-C" function int tvm_dpi_event_count();
  import "DPI-C" function int tvm_dpi_event_overflows();
  import "DPI-C" function int tvm_dpi_errors();
  import "DPI-C" function void tvm_dpi_error(input string message);
  import "DPI-C" function int tvm_dpi_feature_errors();
  import "DPI-C" function int tvm_dpi_aborted_runs();
  import "DPI-C" function int tvm_dpi_stream_runs();
  import "DPI-C" function int tvm_dpi_stream_overlaps();
  import "DPI-C" function int tvm_dpi_runs_checked();
  import "DPI-C" function int tvm_dpi_runs_open();
  import "DPI-C" function longint tvm_dpi_hop_terms();
  import "DPI-C" function longint tvm_dpi_hop_live_terms();
  import "DPI-C" function longint tvm_dpi_hop_all_terms();
  import "DPI-C" function longint tvm_dpi_hop_dropped();
  import "DPI-C" function longint tvm_dpi_hop_decode_cycles();
  import "DPI-C" function void tvm_dpi_set_zero_skip(input int on);
  import "DPI-C" function int tvm_dpi_busy_report(input int enforce);
  import "DPI-C" function void tvm_dpi_dump_open(input string path);
  import "DPI-C" function void tvm_dpi_dump_close();
  import "DPI-C" function void tvm_dpi_cover_report();
  import "DPI-C" function int tvm_dpi_fe_present();
  import "DPI-C" function void tvm_dpi_fe_check(input int on);
  import "DPI-C" function void tvm_dpi_fe_reset();
  import "DPI-C" function void tvm_dpi_fe_reg(input int offset, input int value);
  import "DPI-C" function void tvm_dpi_pcm(input int ch0, input int ch1);
  import "DPI-C" function void tvm_dpi_desc_load(input int slot, input int src, input int bytes,
                                                 input int irq, output bit [127:0] words);
  import "DPI-C" function void tvm_dpi_desc_bind(input int model, input int slot, input int chan,
                                                 input int replace, input int at_hop,
                                                 input int irq, output bit [127:0] words);
  import "DPI-C" function void tvm_dpi_desc_thresh(input int model, input int cls, input int on,
                                                   input int off, input int refractory,
                                                   input int irq, output bit [127:0] words);
  import "DPI-C" function int tvm_dpi_bind_refusals();
  import "DPI-C" function int tvm_dpi_stream_checks();
  import "DPI-C" function int tvm_dpi_warm_decisions();
  import "DPI-C" function void tvm_dpi_scores_open(input string path);
  import "DPI-C" function void tvm_dpi_scores_close();
  import "DPI-C" function int tvm_dpi_off_transitions();
  import "DPI-C" function int tvm_dpi_refractory_holds();

  localparam int unsigned ImageBase = 32'h2010_0000;
  localparam int unsigned ImageStride = 32'h0001_0000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A pending bind's header read gets its slot grant at once between hops, so
  // a bind is due five cycles after it completed, as the specification states
  a_bind_header_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(u_dut.u_sched.bind_busy) |-> u_dut.u_sched.bind_busy [* 3] ##1 !u_dut.u_sched.bind_busy);
  longint cycle = 0;
  localparam time ClockPeriod = 2604;
  always #(ClockPeriod / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // APB
  logic [11:0] paddr = '0;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire pready, pslverr;
  wire [31:0] prdata;

  // AXI
  wire arvalid, arready, arlock, rvalid, rready, rlast;
  wire [3:0] arid, arcache, rid;
  wire [31:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize, arprot;
  wire [1:0] arburst, rresp;
  wire [63:0] rdata;

  // PCM and interrupt
  logic tvalid = 1'b0;
  logic [31:0] tdata = '0;
  wire tready, irq;

  tv_top u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .tvalid (tvalid),
      .tready (tready),
      .tdata  (tdata),
      .irq    (irq)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // Testbench state
  int errors = 0;
  string test_name = "minimal";
  string image_dir = "build/top/images";
  longint watchdog_limit = 4_000_000;
  int apb_gap_max = 3;
  int apb_transfers = 0, apb_back_to_back = 0;
  time apb_last_edge = 0;
  int slot_image[3] = '{-1, -1, -1};
  int image_bytes[16];
  int desc_done_seen = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR tb: %s (cycle %0d)", message, cycle);
  endtask

  // Port rules in reset
  always @(posedge clk) begin
    if (!rst_n && (tready || arvalid || rready || pready || irq))
      fail($sformatf("port active in reset: tready %b arvalid %b rready %b pready %b irq %b",
                     tready, arvalid, rready, pready, irq));
  end

  // Bus trace for debugging (+apb_trace), event port lines in the monitor below
  bit apb_trace = 1'b0;
  always @(posedge clk) begin
    if (apb_trace && psel)
      $display("apb %0d %s %s %h w %h r %h ready %b err %b", cycle, penable ? "access" : "setup ",
               pwrite ? "W" : "R", paddr, pwdata, prdata, pready, pslverr);
  end

  // prdata outside the access phase of a read
  always @(posedge clk) begin
    if (rst_n && !(psel && penable && !pwrite) && prdata !== 32'h0)
      fail($sformatf("prdata %h outside the access phase of a read", prdata));
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("ERROR tb: watchdog expired at cycle %0d", cycle);
      $display("FAIL tb_top %s", test_name);
      $fatal(1);
    end
  end

  // APB driver

  // The performance reader shares the bus with the test, one transfer at a time
  bit apb_lock = 1'b0;

  // CTRL as our own writes left it, and whether skipping runs unless a test turns it off
  logic [31:0] ctrl_value;
  bit zero_skip = 1'b1;

  function automatic logic [31:0] ctrl_bits(input logic [31:0] bits);
    return zero_skip ? bits | TV_CTRL_ZERO_SKIP_MASK : bits & ~TV_CTRL_ZERO_SKIP_MASK;
  endfunction

  // The reader goes first once it waits, so that a test polling the bus cannot hold it off
  // until the next hop ends
  bit reader_waiting = 1'b0;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata_out,
                            output bit error_out);
    while (apb_lock || reader_waiting) @(posedge clk);
    apb_lock = 1'b1;
    apb_transfer(write, addr, wdata, strb, rdata_out, error_out);
    apb_lock = 1'b0;
  endtask

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata_out,
                              output bit error_out);
    repeat ($urandom_range(0, apb_gap_max)) @(posedge clk);

    // The bus is driven with blocking assignments 1 ps after the edge. With
    // nonblocking ones, a release and the next setup phase in one time step
    // were committed out of order by Verilator, which dropped the transfer.
    #1;
    apb_transfers++;
    if ($time - apb_last_edge < ClockPeriod) apb_back_to_back++;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : $urandom;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    do @(posedge clk); while (!pready && rst_n);
    rdata_out = prdata;
    error_out = pslverr || !rst_n;
    apb_last_edge = $time;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (write && !error_out && strb == 4'hF) tvm_dpi_fe_reg(int'(addr), int'(wdata));
    if (write && !error_out && addr == 12'(TV_REG_CTRL))
      for (int b = 0; b < 4; b++) if (strb[b]) ctrl_value[8*b+:8] = wdata[8*b+:8];
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error_flag;
    apb_access(1'b1, addr, data, 4'hF, unused, error_flag);
    if (error_flag) fail($sformatf("APB write %h -> PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit error_flag;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error_flag);
    if (error_flag) fail($sformatf("APB read %h -> PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s: register %h reads %h, want %h under mask %h", what, addr, data, value,
                     mask));
  endtask

  // Descriptors

  task automatic push_desc(input bit [127:0] desc);
    apb_write(12'(TV_REG_DESC0), desc[31:0]);
    apb_write(12'(TV_REG_DESC1), desc[63:32]);
    apb_write(12'(TV_REG_DESC2), desc[95:64]);
    apb_write(12'(TV_REG_DESC3), desc[127:96]);
    apb_write(12'(TV_REG_DESC_PUSH), 32'h0);
  endtask

  // Waits until `count` more descriptors completed; returns the last status
  task automatic wait_desc(input int count, output int status);
    logic [31:0] data;
    int target;
    target = (desc_done_seen + count) & 16'hFFFF;
    for (int k = 0; k < 200000; k++) begin
      apb_read(12'(TV_REG_DESC_DONE), data);
      if ((data & TV_DESC_DONE_COUNT_MASK) == target) begin
        desc_done_seen = target;
        status = int'((data & TV_DESC_DONE_STATUS_MASK) >> TV_DESC_DONE_STATUS_POS);
        return;
      end
      repeat (20) @(posedge clk);
    end
    fail("descriptor did not complete");
    status = -1;
  endtask

  task automatic place_image(input int id, input int unsigned base);
    for (int b = 0; b < image_bytes[id]; b++)
      u_mem.write_byte(base + b, 8'(tvm_dpi_image_byte(id, b)));
  endtask

  task automatic load(input int slot, input int id, input int want_status);
    bit [127:0] desc;
    int status;
    int unsigned base;
    base = ImageBase + ImageStride * id;
    place_image(id, base);
    tvm_dpi_desc_load(slot, int'(base), image_bytes[id], 0, desc);
    push_desc(desc);
    wait_desc(1, status);
    if (status != want_status)
      fail($sformatf("load of image %0d into slot %0d: status %0d, want %0d", id, slot, status,
                     want_status));
    if (status == 0) slot_image[slot] = id;
    else if (want_status != int'(TV_ERR_LOAD_BUSY)) slot_image[slot] = -1;
  endtask

  task automatic bind_model(input int model, input int slot, input int chan, input int at_hop);
    bit [127:0] desc;
    int status;
    tvm_dpi_desc_bind(model, slot, chan, 0, at_hop, 0, desc);
    push_desc(desc);
    wait_desc(1, status);
    if (status != 0) fail($sformatf("bind model %0d slot %0d: status %0d", model, slot, status));
    tvm_dpi_bind(model, slot == 3 ? -1 : slot_image[slot], chan, at_hop);
  endtask

  // Threshold writes the block must pass to tv_det, in order
  int thresh_expected[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.reg_thresh_valid) begin
      int seen, want;
      seen = {u_dut.reg_thresh_model, u_dut.reg_thresh_class, u_dut.reg_thresh_on,
              u_dut.reg_thresh_off, u_dut.reg_thresh_refr};
      if (thresh_expected.size() == 0) fail($sformatf("unexpected threshold write %h", seen));
      else begin
        want = thresh_expected.pop_front();
        if (seen != want) fail($sformatf("threshold write %h, want %h", seen, want));
      end
    end
  end

  task automatic thresh(input int model, input int cls, input int on, input int off,
                        input int refractory);
    bit [127:0] desc;
    int status;
    thresh_expected.push_back({1'(model), 4'(cls), 8'(on), 8'(off), 8'(refractory)});
    tvm_dpi_desc_thresh(model, cls, on, off, refractory, 0, desc);
    push_desc(desc);
    wait_desc(1, status);
    if (status != 0) fail($sformatf("thresh model %0d class %0d: status %0d", model, cls, status));
    tvm_dpi_thresh(model, cls, on, off, refractory);
  endtask

  // With +mel_offset=20 silence gives features of exactly 0, since the floor alone sits at 20
  // log2 units. The default of 30 puts silence at -80.
  int mel_offset = 30;

  // Front end: a plain filter bank, six bins per band, absolute log level
  task automatic configure_front_end();
    apb_write(12'(TV_REG_CTRL), ctrl_bits(32'h0));
    apb_write(12'(TV_REG_MEL_TAB_ADDR), 32'h0);
    for (int band = 0; band < 40; band++)
      for (int k = 0; k < 6; k++)
        apb_write(12'(TV_REG_MEL_TAB_DATA), {16'h8000, 1'b0, 6'(band), 9'(6 * band + k + 1)});
    apb_write(12'(TV_REG_MEL_FLOOR), 32'h0010_0000);
    apb_write(12'(TV_REG_MEL_CTRL), {8'(mel_offset), 3'd0, 1'b0, 4'd0, 6'd0, 10'd240});
    apb_write(12'(TV_REG_MEL_SCALE), {11'd0, 5'd15, 16'd1});
    apb_write(12'(TV_REG_PREEMPH), 32'd31785);
    apb_write(12'(TV_REG_CTRL), ctrl_bits(TV_CTRL_RUN_MASK | TV_CTRL_PREEMPH_EN_MASK));
  endtask

  // Skipping on or off from the next hop, with RUN and PREEMPH_EN kept
  task automatic write_zero_skip(input bit on);
    zero_skip = on;
    apb_write(12'(TV_REG_CTRL), ctrl_bits(ctrl_value));
  endtask

  // PCM driver: tone plus noise on channel 0, a quieter tone on channel 1
  bit pcm_on = 1'b0;
  int pcm_gap_min = 64, pcm_gap_max = 200;
  int pcm_stall_pct = 2;
  longint pcm_sent = 0;
  bit pcm_expect_ready = 1'b0;
  bit pcm_pace = 1'b0;
  bit pcm_steady = 1'b0;
  int pcm_noise_seed = 1;
  longint frame_end_cycle = 0;

  // Noise drawn from the sample index alone, so that a second run of a test hears the same
  // samples whatever its bus traffic draws from $urandom
  function automatic int steady_noise(longint n);
    int unsigned x;
    x = 32'(n) * 32'h9E37_79B1 ^ 32'(pcm_noise_seed) * 32'h85EB_CA6B;
    x ^= x >> 16;
    x *= 32'h7FEB_352D;
    x ^= x >> 15;
    return int'(x % 4001);
  endfunction

  // +pcm=silence sends zeros, and +pcm=tone leaves out the noise, so that the bands far from
  // both tones stay at the floor. +pcm=bands adds a 6 kHz tone to channel 0, so that its
  // silent bands lie between two live ones.
  string pcm_mode = "noise";

  function automatic logic [31:0] pcm_sample(longint n);
    real phase0, phase1, noise;
    int ch0, ch1;
    if (pcm_mode == "silence") return 32'h0;
    phase0 = 2.0 * 3.14159265358979 * 440.0 * real'(n) / 16000.0;
    phase1 = 2.0 * 3.14159265358979 * (1200.0 + 0.05 * real'(n % 16000)) * real'(n) / 16000.0;
    noise = real'(pcm_steady ? steady_noise(n) : $urandom_range(0, 4000)) - 2000.0;
    if (pcm_mode == "tone" || pcm_mode == "bands") noise = 0.0;
    ch0 = int'(8000.0 * $sin(phase0) + noise);
    if (pcm_mode == "bands")
      ch0 += int'(6000.0 * $sin(2.0 * 3.14159265358979 * 6000.0 * real'(n) / 16000.0));
    ch1 = int'(2000.0 * $sin(phase1));
    return {16'(ch1), 16'(ch0)};
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && pcm_on && !tvalid) begin
        int gap;
        gap = $urandom_range(pcm_gap_min, pcm_gap_max);
        if ($urandom_range(0, 99) < pcm_stall_pct) gap += 3000;
        repeat (gap) @(posedge clk);
        if (pcm_pace) pace_frame();
        if (rst_n && pcm_on) begin
          tvalid <= 1'b1;
          tdata <= pcm_sample(pcm_sent);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
    end else if (tvalid && !tready && pcm_expect_ready) begin
      fail("TREADY low at a spacing the specification allows");
      pcm_expect_ready <= 1'b0;
    end else if (tvalid && tready) begin
      tvm_dpi_pcm(int'($signed(tdata[15:0])), int'($signed(tdata[31:16])));
      if (pcm_sent % 256 == 255) frame_end_cycle <= cycle;
      pcm_sent <= pcm_sent + 1;
      tvalid <= 1'b0;
    end
  end

  // Streaming models: where each stream started and the first hop that may decide
  bit model_streams[2] = '{1'b0, 1'b0};
  int model_warmup[2] = '{0, 0};
  int stream_start[2] = '{0, 0};
  int event_floor[2] = '{0, 0};
  int first_event_hop[2] = '{-1, -1};
  bit restart_after_overrun = 1'b0;

  function automatic void restart_streams(input int hop);
    for (int m = 0; m < 2; m++)
      if (model_streams[m]) begin
        stream_start[m] = hop;
        event_floor[m] = hop + model_warmup[m];
        first_event_hop[m] = -1;
      end
  endfunction

  // Monitors: hop start, feature copy, decisions

  bit hop_running = 1'b0;
  longint hop_start_cycle, hop_last_done;
  int hops_started = 0, overruns_seen = 0, model_errors_seen = 0;
  int stream_errors_seen = 0, hop_stream_errors = 0;
  int check_bound_at = -1;
  int det_pushes, det_drops, drops_seen = 0;
  int decisions_started = 0, last_logits_seen = 0, pops_seen = 0, pops_meeting_arrivals = 0;
  int decisions_of[2] = '{0, 0};
  int layers_taken = 0;
  bit pop_before = 1'b0;
  longint last_hop_cycles;
  int frames_seen = 0;

  // Per hop: the skip setting the model was given, the layer kinds handed over, and the
  // model's figures taken at the end of the hop for the register reader below
  bit hop_zero_skip;
  int hop_kinds = 0, hop_number = 0, hops_ended = 0;
  longint want_col_busy, want_dropped;
  bit perf_due = 1'b0;
  int perf_checks = 0;
  int trace = 0;

  // Cycle trace for the layer figures (+cycles=FILE): hop starts and ends, layer handovers,
  // runs of retired terms, writes and decisions, each with its cycle
  int cycle_trace = 0;
  longint retire_start = 0, retire_length = 0;

  // Whether a GRU layer holds the engine: from its first dense term to its h' write, which is
  // the next write, with its retires. Layers are handed over ahead of their turn, so the
  // handover alone does not place the layer.
  bit gru_pending = 1'b0, gru_layer = 1'b0;
  int gru_retires = 0;
  longint gru_start_offset = -1;
  bit overrun_in_gru = 1'b0;
  longint overrun_offset = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_mel.mel_feat_wr_valid)
        tvm_dpi_feature(int'(u_dut.u_mel.mel_feat_wr_chan), int'(u_dut.u_mel.mel_feat_wr_band),
                        int'(u_dut.u_mel.mel_feat_wr_hop), int'($signed(u_dut.u_mel.mel_feat_wr_value)));

      if (u_dut.sched_frame_ack) begin
        frames_seen++;
        if (u_dut.sched_err_overrun) begin
          overruns_seen++;
          restart_after_overrun = 1'b1;
          overrun_in_gru = gru_layer && gru_retires > 0;
          overrun_offset = cycle - hop_start_cycle;
          if (cycle_trace) $fdisplay(cycle_trace, "o %0d %0d", cycle, overrun_in_gru);
          if (!hop_running) fail("overrun flagged with no hop running");
        end else begin
          if (hop_running) fail("hop started while the previous one runs");
          hop_zero_skip = (ctrl_value & TV_CTRL_ZERO_SKIP_MASK) != 0;
          tvm_dpi_set_zero_skip(int'(hop_zero_skip));
          void'(tvm_dpi_hop_start(int'(u_dut.mel_frame_hop)));
          hop_running = 1'b1;
          hop_start_cycle = cycle;
          hop_number = int'(u_dut.mel_frame_hop);
          hop_kinds = 0;
          if (trace) $fdisplay(trace, "hop %0d start skip %0d", hop_number, hop_zero_skip);
          check_bound_at = 2;
          hops_started++;
          if (cycle_trace) $fdisplay(cycle_trace, "h %0d %0d", cycle, hop_number);
          if (restart_after_overrun) restart_streams(int'(u_dut.mel_frame_hop));
          restart_after_overrun = 1'b0;
        end
      end

      if (check_bound_at == 0) tvm_dpi_check_bound(int'(u_dut.sched_bound));
      if (check_bound_at >= 0) check_bound_at--;

      if (u_dut.sched_copy_wr_valid) begin
        tvm_dpi_copy_word(int'(u_dut.sched_copy_wr_word), u_dut.sched_copy_wr_data);
        if (trace)
          $fdisplay(trace, "copy %0d %h", u_dut.sched_copy_wr_word, u_dut.sched_copy_wr_data);
      end

      if (u_dut.sched_err_model) model_errors_seen++;
      if (u_dut.sched_lcfg_valid && u_dut.loop_lcfg_ready) begin
        layers_taken++;
        hop_kinds |= 1 << u_dut.sched_lcfg_kind;
        if (u_dut.sched_lcfg_kind == 4'd7) gru_pending = 1'b1;
        if (cycle_trace) $fdisplay(cycle_trace, "l %0d %0d", cycle, u_dut.sched_lcfg_kind);
      end

      if (u_dut.u_sched.sched_err_stream) begin
        stream_errors_seen++;
        hop_stream_errors++;
        if (!hop_running) fail("STREAM_BAD pulse outside a hop");
      end

      if (u_dut.sched_det_start) begin
        tvm_dpi_det_start(int'(u_dut.sched_det_model), int'(u_dut.sched_det_nclass),
                          int'(u_dut.sched_det_hop));
        det_pushes = 0;
        det_drops = 0;
        decisions_started++;
        decisions_of[u_dut.sched_det_model]++;
      end

      if (apb_trace && (u_dut.reg_evt_pop || u_dut.det_evt_push || u_dut.det_err_ovf))
        $display("event port %0d pop %b push %b drop %b count %0d", cycle, u_dut.reg_evt_pop,
                 u_dut.det_evt_push, u_dut.det_err_ovf, u_dut.det_evt_count);

      // Push reports come one cycle after the push. The pop of the previous
      // cycle has already acted on the FIFO, and this cycle's pop acts after
      // the reported arrival.
      if ((u_dut.det_evt_push || u_dut.det_err_ovf) && pop_before) pops_meeting_arrivals++;
      if (u_dut.det_evt_push) begin
        det_pushes++;
        tvm_dpi_event_arrival(1);
      end
      if (u_dut.det_err_ovf) begin
        det_drops++;
        drops_seen++;
        tvm_dpi_event_arrival(0);
      end
      if (u_dut.reg_evt_pop) begin
        tvm_dpi_event_pop_pulse();
        pops_seen++;
      end
      pop_before = u_dut.reg_evt_pop;
      if (u_dut.det_done) begin
        tvm_dpi_det_done(det_pushes, det_drops, cycle);
        hop_last_done = cycle;
        if (cycle_trace) $fdisplay(cycle_trace, "d %0d", cycle);
      end

      if (u_dut.sched_hop_done) begin
        if (!hop_running) fail("hop done with no hop running");

        tvm_dpi_check_bound(int'(u_dut.sched_bound));
        tvm_dpi_hop_end(hop_stream_errors);
        hop_stream_errors = 0;
        hop_running = 1'b0;
        last_hop_cycles = hop_last_done - hop_start_cycle;
        want_col_busy = tvm_dpi_hop_terms();
        want_dropped = tvm_dpi_hop_dropped();
        if (perf_due) fail("a hop ended before the registers of the one before it were read");
        perf_due = 1'b1;
        hops_ended++;
        gru_pending = 1'b0;
        gru_layer = 1'b0;
        if (cycle_trace) begin
          if (retire_length > 0) $fdisplay(cycle_trace, "r %0d %0d", retire_start, retire_length);
          retire_length = 0;
          $fdisplay(cycle_trace, "e %0d %0d", cycle, hop_number);
          void'(tvm_dpi_busy_report(0));
        end
        if (trace) begin
          $fwrite(trace, "hop %0d end cycles %0d kinds %h", hop_number,
                  hop_last_done > hop_start_cycle ? last_hop_cycles : -1, hop_kinds);
          $fdisplay(trace, " terms %0d all %0d dropped %0d decode_cycles %0d", want_col_busy,
                    tvm_dpi_hop_all_terms(), want_dropped, tvm_dpi_hop_decode_cycles());
        end
      end
    end else begin
      hop_running = 1'b0;
      hop_stream_errors = 0;
      check_bound_at = -1;
      gru_pending = 1'b0;
      gru_layer = 1'b0;
      frames_seen = 0;
      restart_after_overrun = 1'b0;
      perf_due = 1'b0;
      ctrl_value = TV_CTRL_ZERO_SKIP_MASK;
    end
  end

  // PERF_COL_BUSY and PERF_DROPPED after every hop, against the model's live terms and dropped
  // weights. A reset during the reads clears both registers, so that hop goes unchecked.
  int resets_seen = 0;
  always @(negedge rst_n) resets_seen++;

  initial begin : perf_reader
    forever begin
      @(posedge clk);
      if (rst_n && perf_due) begin
        logic [31:0] col_busy, dropped;
        bit col_error, drop_error;
        int resets, ended;
        longint col_want, drop_want;
        resets = resets_seen;
        ended = hops_ended;
        col_want = want_col_busy;
        drop_want = want_dropped;
        reader_waiting = 1'b1;
        while (apb_lock) @(posedge clk);
        apb_lock = 1'b1;
        reader_waiting = 1'b0;
        apb_transfer(1'b0, 12'(TV_REG_PERF_COL_BUSY), 32'h0, 4'h0, col_busy, col_error);
        apb_transfer(1'b0, 12'(TV_REG_PERF_DROPPED), 32'h0, 4'h0, dropped, drop_error);
        apb_lock = 1'b0;
        if (resets_seen == resets) begin
          if (hops_ended != ended) fail("a hop ended while the performance registers were read");
          if (col_error || drop_error) fail("PSLVERR on a performance register");
          if (longint'(col_busy) != col_want)
            fail($sformatf("hop %0d: PERF_COL_BUSY %0d, want %0d live terms", hop_number,
                           col_busy, col_want));
          if (longint'(dropped) != drop_want)
            fail($sformatf("hop %0d: PERF_DROPPED %0d, want %0d", hop_number, dropped,
                           drop_want));
          if (trace)
            $fdisplay(trace, "perf %0d col_busy %0d dropped %0d", hop_number, col_busy, dropped);
          perf_checks++;
          perf_due = 1'b0;
        end
      end
    end
  end

  // Monitors on the engine clock
  always @(posedge u_dut.eclk) begin
    if (rst_n) begin
      if (u_dut.wdec_term_valid && u_dut.loop_term_ready)
        tvm_dpi_term(int'(u_dut.wdec_term_eop), int'(u_dut.wdec_term_neg),
                     int'(u_dut.wdec_term_shift), int'(u_dut.wdec_term_first),
                     int'(u_dut.wdec_term_last), int'(u_dut.wdec_term_oc),
                     int'(u_dut.wdec_term_ic), int'(u_dut.wdec_term_tap),
                     int'(u_dut.wdec_term_empty), int'(u_dut.wdec_term_dense),
                     u_dut.wdec_term_lane_nz, u_dut.wdec_term_lane_neg,
                     u_dut.wdec_term_lane_shift, int'(u_dut.wdec_term_h));
      if (u_dut.col_retire) tvm_dpi_retire(cycle);
      if (gru_pending && u_dut.wdec_term_valid && u_dut.loop_term_ready && u_dut.wdec_term_dense &&
          !u_dut.wdec_term_eop) begin
        gru_pending = 1'b0;
        gru_layer = 1'b1;
        gru_retires = 0;
        gru_start_offset = cycle - hop_start_cycle;
      end
      if (u_dut.col_retire && gru_layer) gru_retires++;
      if (u_dut.post_wr_valid && gru_layer) gru_layer = 1'b0;
      if (cycle_trace && u_dut.col_retire) begin
        if (retire_length > 0 && cycle != retire_start + retire_length) begin
          $fdisplay(cycle_trace, "r %0d %0d", retire_start, retire_length);
          retire_length = 0;
        end
        if (retire_length == 0) retire_start = cycle;
        retire_length++;
      end
      if (cycle_trace && u_dut.post_wr_valid)
        $fdisplay(cycle_trace, "w %0d %0d %0d", cycle, u_dut.post_wr_buf, u_dut.post_wr_word);
      if (u_dut.post_wr_valid) begin
        tvm_dpi_post_write(int'(u_dut.post_wr_buf), int'(u_dut.post_wr_word), u_dut.post_wr_data,
                           cycle);
        if (trace)
          $fdisplay(trace, "write %0d %0d %h", u_dut.post_wr_buf, u_dut.post_wr_word,
                    u_dut.post_wr_data);
      end
      if (u_dut.post_logit_valid && u_dut.post_logit_last) last_logits_seen++;
      if (u_dut.post_logit_valid) begin
        tvm_dpi_logit(int'(u_dut.post_logit_class), int'($signed(u_dut.post_logit_value)),
                      int'(u_dut.post_logit_last));
        if (trace)
          $fdisplay(trace, "logit %0d %0d %0d", u_dut.post_logit_class,
                    $signed(u_dut.post_logit_value), u_dut.post_logit_last);
      end
    end
  end

  // Sequencing helpers

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    tvm_dpi_reset();
    tvm_dpi_fe_reset();
    thresh_expected.delete();
    desc_done_seen = 0;
    drops_seen = 0;
    slot_image = '{-1, -1, -1};
    pcm_sent = 0;
    ctrl_value = TV_CTRL_ZERO_SKIP_MASK;
    rst_n <= 1'b1;
  endtask

  task automatic wait_hops(input int count, input longint limit);
    int target;
    longint start;
    target = hops_started + count;
    start = cycle;
    while (hops_started < target && cycle - start < limit) @(posedge clk);
    if (hops_started < target) fail($sformatf("only %0d of %0d hops started", hops_started, target));
  endtask

  task automatic wait_idle(input longint limit);
    longint start;
    start = cycle;
    @(posedge clk);
    while ((hop_running || tvm_dpi_runs_open() > 0) && cycle - start < limit) @(posedge clk);
    if (hop_running) fail("hop did not finish");
    else if (tvm_dpi_runs_open() > 0)
      fail($sformatf("%0d model runs never delivered their writes", tvm_dpi_runs_open()));
    repeat (20) @(posedge clk);
  endtask

  // EVENT_HOP and EVENT_INFO of every event popped
  int popped_hop[$], popped_info[$];

  // Reads the head event, compares it with the model and pops it
  task automatic pop_event(input int index);
    logic [31:0] hop, info;
    int want_hop, want_info;
    apb_read(12'(TV_REG_EVENT_HOP), hop);
    apb_read(12'(TV_REG_EVENT_INFO), info);
    if (tvm_dpi_event_peek(want_hop, want_info) < 0)
      fail($sformatf("event %0d read before its decision ended", index));
    else if (hop != want_hop || info != want_info)
      fail($sformatf("event %0d: hop %0d info %h, want hop %0d info %h", index, hop, info,
                     want_hop, want_info));
    if (int'(hop) < event_floor[info[12]])
      fail($sformatf("event %0d of model %0d at hop %0d, inside the warm-up that ends at hop %0d",
                     index, info[12], hop, event_floor[info[12]]));
    popped_hop.push_back(int'(hop));
    popped_info.push_back(int'(info));
    if (first_event_hop[info[12]] < 0) first_event_hop[info[12]] = int'(hop);
    if (trace) $fdisplay(trace, "event %0d %h", hop, info);
    apb_write(12'(TV_REG_EVENT_POP), 32'h0);

    // the pop pulse reaches the model in the cycle after the access
    @(posedge clk);
    #1;
  endtask

  // Pops every event and compares it with the model's FIFO
  task automatic check_events(output int popped);
    logic [31:0] count, hop, info;
    int want_hop, want_info;
    popped = 0;
    // EVENT_COUNT against the model would race with a decision in flight
    if (hop_running) fail("events popped while a hop runs");
    apb_read(12'(TV_REG_EVENT_COUNT), count);
    if (int'(count & TV_EVENT_COUNT_MASK) != tvm_dpi_event_count())
      fail($sformatf("EVENT_COUNT %0d, want %0d", count, tvm_dpi_event_count()));
    while (tvm_dpi_event_count() > 0) begin
      pop_event(popped);
      popped++;
    end
    expect_reg(12'(TV_REG_EVENT_COUNT), TV_EVENT_COUNT_MASK, 0, "events left");
    expect_reg(12'(TV_REG_EVENT_INFO), TV_EVENT_INFO_VALID, 0, "EVENT_INFO valid when empty");
  endtask

  task automatic start_stream(input int gap_min, input int gap_max);
    pcm_gap_min = gap_min;
    pcm_gap_max = gap_max;
    pcm_on = 1'b1;
  endtask

  // Loads a model, binds it and sets every class to fire at `on` (none: reset thresholds)
  task automatic setup_model(input int model, input int slot, input int id, input int chan,
                             input int on);
    load(slot, id, 0);
    if (on >= 0) for (int c = 0; c < 16; c++) thresh(model, c, on, on > 10 ? on - 10 : 0, 250);
    bind_model(model, slot, chan, 0);
  endtask

  task automatic check_perf_registers();
    logic [31:0] data;
    apb_read(12'(TV_REG_PERF_COL_BUSY), data);
    if (longint'(data) != tvm_dpi_hop_terms())
      fail($sformatf("PERF_COL_BUSY %0d, want %0d terms", data, tvm_dpi_hop_terms()));
    apb_read(12'(TV_REG_PERF_DROPPED), data);
    if (longint'(data) != tvm_dpi_hop_dropped())
      fail($sformatf("PERF_DROPPED %0d, want %0d", data, tvm_dpi_hop_dropped()));
    apb_read(12'(TV_REG_PERF_HOP_CYCLES), data);
    if (longint'(data) != last_hop_cycles)
      fail($sformatf("PERF_HOP_CYCLES %0d, measured %0d", data, last_hop_cycles));
    $display("hop cycles %0d, terms %0d, ratio %0.3f", last_hop_cycles, tvm_dpi_hop_terms(),
             real'(last_hop_cycles) / real'(tvm_dpi_hop_terms()));
    $display("hop figures: cycles %0d retired %0d live terms %0d all terms %0d dropped %0d%s%0d",
             last_hop_cycles, tvm_dpi_hop_terms(), tvm_dpi_hop_live_terms(),
             tvm_dpi_hop_all_terms(), tvm_dpi_hop_dropped(), " decode cycles ",
             tvm_dpi_hop_decode_cycles());
  endtask

  function automatic int load_image(input int id, input string name);
    image_bytes[id] = tvm_dpi_image_load(id, {image_dir, "/", name, ".bin"});
    if (image_bytes[id] <= 0) begin
      $display("ERROR tb: image %s missing", name);
      errors++;
    end
    return image_bytes[id];
  endfunction

  // Tests

  task automatic test_minimal();
    int popped;
    logic [31:0] data;
    void'(load_image(0, "minimal"));
    expect_reg(12'(TV_REG_ID), 32'hFFFF_FFFF, TV_ID_VALUE, "ID");
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK);
    apb_write(12'(TV_REG_DET_CFG), 32'h0000_0002);
    tvm_dpi_det_cfg(2);
    configure_front_end();
    setup_model(0, 0, 0, 0, 20);
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_SLOT_VALID_MASK, 32'h1, "slot 0 valid");
    start_stream(64, 200);
    wait_hops(3, 600_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    check_perf_registers();
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_BOUND_MASK | TV_STATUS_MODEL0_SLOT_MASK,
               (1 << TV_STATUS_BOUND_POS), "model 0 bound to slot 0");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error");
    if (tvm_dpi_event_count() > 0) begin
      expect_reg(12'(TV_REG_IRQ_STATUS), TV_IRQ_EVENT_MASK, TV_IRQ_EVENT_MASK, "EVENT interrupt status");
      expect_reg(12'(TV_REG_IRQ_ENABLE), TV_IRQ_EVENT_MASK | TV_IRQ_DONE_MASK | TV_IRQ_ERROR_MASK, TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK, "IRQ_ENABLE");
      if (!irq) fail("irq low with IRQ_STATUS.EVENT and IRQ_ENABLE.EVENT set");
    end else begin
      fail("no event expected with ON = 20; the test needs one");
    end
    check_events(popped);
    apb_write(12'(TV_REG_IRQ_STATUS), TV_IRQ_EVENT_MASK);
    repeat (2) @(posedge clk);
    if (irq) fail("irq still high after the W1C");
    apb_read(12'(TV_REG_HOP), data);
    $display("hops %0d, events %0d, runs checked %0d", data, popped, tvm_dpi_runs_checked());
    if (tvm_dpi_runs_checked() < 3) fail("fewer than three model runs checked");
  endtask

  task automatic test_corner();
    int popped;
    void'(load_image(1, "minimal_corner"));
    void'(load_image(2, "reference_corner"));
    configure_front_end();
    setup_model(0, 0, 1, 0, 30);
    setup_model(1, 1, 2, 1, 30);
    start_stream(64, 120);
    wait_hops(1, 600_000);
    pcm_on = 1'b0;
    wait_idle(1_500_000);
    if (tvm_dpi_runs_checked() < 2) fail("both models must run");
    check_events(popped);
  endtask

  // Both models on a long stream, for the float comparison
  task automatic test_stream();
    int hops, popped;
    hops = 8;
    void'($value$plusargs("hops=%d", hops));
    void'(load_image(0, "minimal"));
    void'(load_image(1, "minimal_b"));
    configure_front_end();
    setup_model(0, 0, 0, 0, 100);
    setup_model(1, 1, 1, 1, 100);
    start_stream(60, 90);
    wait_hops(hops, 100_000 * longint'(hops));
    pcm_on = 1'b0;
    wait_idle(400_000);
    check_events(popped);
    if (tvm_dpi_runs_checked() < 2 * hops) fail("a model run was missed");
  endtask

  // A frame on a running hop with a bind pending and loads queued to the busy slots
  task automatic test_overrun();
    logic [31:0] data;
    int status;
    bit [127:0] desc;
    void'(load_image(0, "minimal"));
    void'(load_image(1, "minimal_b"));
    configure_front_end();
    load(1, 1, 0);
    setup_model(0, 0, 0, 0, 60);
    setup_model(1, 2, 1, 1, 60);
    start_stream(60, 90);
    wait_hops(1, 600_000);
    apb_read(12'(TV_REG_HOP), data);
    bind_model(0, 1, 0, int'(data) + 3);

    // both loads meet a busy slot: slot 0 is bound, slot 1 has the pending bind
    place_image(0, ImageBase);
    tvm_dpi_desc_load(0, int'(ImageBase), image_bytes[0], 0, desc);
    push_desc(desc);
    wait_desc(1, status);
    if (status != int'(TV_ERR_LOAD_BUSY))
      fail($sformatf("load into the bound slot: status %0d, want LOAD_BUSY", status));
    tvm_dpi_desc_load(1, int'(ImageBase), image_bytes[0], 0, desc);
    push_desc(desc);
    wait_desc(1, status);
    if (status != int'(TV_ERR_LOAD_BUSY))
      fail($sformatf("load into the pending slot: status %0d, want LOAD_BUSY", status));

    // samples as fast as the block takes them, so frames land on running hops
    start_stream(1, 4);
    while (overruns_seen == 0 && cycle < watchdog_limit - 500_000) @(posedge clk);
    start_stream(60, 90);
    wait_hops(4, 800_000);
    pcm_on = 1'b0;
    wait_idle(400_000);

    if (overruns_seen == 0) fail("no overrun happened");
    expect_reg(12'(TV_REG_PERF_OVERRUNS), 32'hFFFF_FFFF, 32'(overruns_seen), "PERF_OVERRUNS");
    expect_reg(12'(TV_REG_ERR_STATUS), (1 << TV_ERR_OVERRUN) | (1 << TV_ERR_LOAD_BUSY),
               (1 << TV_ERR_OVERRUN) | (1 << TV_ERR_LOAD_BUSY), "OVERRUN and LOAD_BUSY");
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_MODEL0_SLOT_MASK, 1 << TV_STATUS_MODEL0_SLOT_POS,
               "model 0 moved to slot 1");
    $display("overruns %0d, runs checked %0d", overruns_seen, tvm_dpi_runs_checked());
    check_events(status);
  endtask

  // Input level (2, 1), average pooling, a stride on one axis, channel 1
  task automatic test_mixed();
    void'(load_image(0, "mixed"));
    configure_front_end();
    setup_model(0, 0, 0, 1, -1);
    start_stream(64, 160);
    wait_hops(2, 600_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    if (tvm_dpi_runs_checked() < 2) fail("the model did not run twice");
  endtask

  // Any image on one or both models: +model0=NAME, +model1=NAME, +hops=N
  task automatic test_net();
    string names[2];
    int models;
    int hops;
    int on;
    hops = 2;
    on = 20;
    void'($value$plusargs("hops=%d", hops));
    void'($value$plusargs("on=%d", on));
    models = 0;
    if ($value$plusargs("model0=%s", names[0])) models = 1;
    if (models == 1 && $value$plusargs("model1=%s", names[1])) models = 2;
    if (models == 0) fail("net test without +model0");
    for (int m = 0; m < models; m++) void'(load_image(m, names[m]));
    configure_front_end();
    for (int m = 0; m < models; m++) setup_model(m, m, m, m, on);
    start_stream(64, 160);
    wait_hops(hops, 600_000 * models);
    pcm_on = 1'b0;
    wait_idle(400_000 * models);
    if (tvm_dpi_runs_checked() < hops * models)
      fail($sformatf("%0d model runs checked, want %0d", tvm_dpi_runs_checked(), hops * models));
    begin
      int popped;
      check_events(popped);
    end
  endtask

  // One stretch of PCM that starts `count` hops, then a quiet engine. The sample gaps are 64 to
  // 160 cycles unless +run_gap_min=N and +run_gap_max=N say otherwise.
  int run_gap_min = 64, run_gap_max = 160;

  task automatic run_hops(input int count);
    start_stream(run_gap_min, run_gap_max);
    wait_hops(count, 600_000 * longint'(count));
    pcm_on = 1'b0;
    wait_idle(400_000);
  endtask

  task automatic expect_irq(input bit level, input string what);
    repeat (2) @(posedge clk);
    if (irq !== level) fail($sformatf("%s: irq %b, want %b", what, irq, level));
  endtask

  // One error code alone, with ERROR enabled, then cleared by software
  task automatic expect_error_then_clear(input int code, input string name, input string what);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 1 << code, {what, ": ", name});
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, TV_ERR_FIRST_VALID | code,
               {what, ": ERR_FIRST"});
    expect_reg(12'(TV_REG_IRQ_STATUS), TV_IRQ_ERROR_MASK, TV_IRQ_ERROR_MASK,
               {what, ": IRQ_STATUS.ERROR"});
    expect_irq(1'b1, {what, ": ", name, " with ERROR enabled"});
    apb_write(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF);
    apb_write(12'(TV_REG_IRQ_STATUS), TV_IRQ_ALL_MASK);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, {what, ": ERR_STATUS cleared"});
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, 0, {what, ": ERR_FIRST cleared"});
    expect_irq(1'b0, {what, ": after the clears"});
  endtask

  // Events pile up over several hops with nothing popped, then drain and flow again. With
  // pop_during_decision, pops from the full FIFO also meet the next decision's events.
  task automatic test_event_overflow(input bit pop_during_decision);
    int popped;
    int drops_before, pops_before, logits_before, gap;
    void'(load_image(0, "minimal"));
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    load(0, 0, 0);
    for (int c = 0; c < 16; c++) thresh(0, c, 0, 0, 0);
    bind_model(0, 0, 0, 0);

    // With ON = 0 every class turns on at the first decision after a bind, and the
    // bind clears the hysteresis, so we rebind before each round to get a full set again.
    for (int round = 0; round < 3; round++) begin
      if (round > 0) bind_model(0, 0, 0, 0);
      run_hops(1);
      expect_reg(12'(TV_REG_EVENT_COUNT), TV_EVENT_COUNT_MASK, tvm_dpi_event_count(),
                 $sformatf("events held after round %0d", round));
      if (round == 0) begin
        if (tvm_dpi_event_count() == 0 || tvm_dpi_event_overflows() != 0)
          fail("the first round must leave the FIFO part full");
        expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error below the FIFO depth");
        expect_irq(1'b0, "events alone with only ERROR enabled");
      end
    end
    if (tvm_dpi_event_count() != 16 || tvm_dpi_event_overflows() == 0)
      fail($sformatf("model FIFO holds %0d events after %0d drops, the test needs it full",
                     tvm_dpi_event_count(), tvm_dpi_event_overflows()));
    if (drops_seen != tvm_dpi_event_overflows())
      fail($sformatf("%0d events dropped, want %0d", drops_seen, tvm_dpi_event_overflows()));

    // sticky error, interrupt, then the kept events oldest first
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 1 << TV_ERR_EVENT_OVF, "EVENT_OVF");
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, TV_ERR_FIRST_VALID | TV_ERR_EVENT_OVF,
               "ERR_FIRST after the overflow");
    expect_reg(12'(TV_REG_IRQ_STATUS), TV_IRQ_ALL_MASK, TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK,
               "IRQ_STATUS after the overflow");
    expect_irq(1'b1, "overflow with ERROR enabled");

    // pops from the full FIFO while the next decision's events arrive
    if (pop_during_decision) begin
      pops_before = pops_seen;
      bind_model(0, 0, 0, 0);
      start_stream(64, 160);

      // the decision runs once the last logit is in, so the pops start there
      logits_before = last_logits_seen;
      while (last_logits_seen == logits_before && cycle < watchdog_limit) @(posedge clk);
      gap = apb_gap_max;
      apb_gap_max = 0;
      for (int k = 0; k < 8; k++) pop_event(k);
      apb_gap_max = gap;
      pcm_on = 1'b0;
      wait_idle(400_000);
      if (pops_seen - pops_before != 8) fail($sformatf("%0d pops reached tv_det, want 8",
                                                        pops_seen - pops_before));
      if (pops_meeting_arrivals == 0) fail("no pop met an arriving event");
    end

    // what is left comes out oldest first
    check_events(popped);
    if (popped == 0) fail("no event left to pop");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 1 << TV_ERR_EVENT_OVF,
               "EVENT_OVF stays set after the pops");

    apb_write(12'(TV_REG_ERR_STATUS), 1 << TV_ERR_EVENT_OVF);
    apb_write(12'(TV_REG_IRQ_STATUS), TV_IRQ_ALL_MASK);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "EVENT_OVF cleared");
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, 0, "ERR_FIRST cleared");
    expect_irq(1'b0, "after the clears");

    // the drained FIFO takes events again
    drops_before = tvm_dpi_event_overflows();
    bind_model(0, 0, 0, 0);
    run_hops(1);
    if (tvm_dpi_event_count() == 0 || tvm_dpi_event_overflows() != drops_before)
      fail("the last round must store events without a drop");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no overflow after the pops");
    expect_reg(12'(TV_REG_IRQ_STATUS), TV_IRQ_ALL_MASK, TV_IRQ_EVENT_MASK,
               "EVENT set again, no ERROR");
    expect_irq(1'b0, "new events with only ERROR enabled");
    check_events(popped);
    $display("events: %0d dropped, %0d stored in the last round, %0d pops met an arrival",
             drops_seen, popped, pops_meeting_arrivals);
  endtask

  // Comma-separated image names from a plusarg
  function automatic void split_names(input string text, ref string names[$]);
    int start;
    start = 0;
    for (int k = 0; k <= text.len(); k++)
      if (k == text.len() || text[k] == ",") begin
        if (k > start) names.push_back(text.substr(start, k - 1));
        start = k + 1;
      end
  endfunction

  // Thresholds of both models: the good one as in the other tests, and on the model under
  // test classes 0 to 3 turn on at any score, so a decision it should not make shows events.
  task automatic model_bad_thresholds(input int bad_model);
    for (int c = 0; c < 16; c++) begin
      thresh(1 - bad_model, c, 20, 10, 250);
      if (c < 4) thresh(bad_model, c, 0, 0, 0);
      else thresh(bad_model, c, 255, 0, 0);
    end
  endtask

  // Each image runs as one model for two hops beside minimal on the other model.
  // +bad=A,B runs bad images as model 1, +control=C good images as model 1, and
  // +bad_first=D,E bad images as model 0. Without plusargs the five layer-rule images run.
  task automatic test_model_bad();
    string names[$], controls[$], first[$], text;
    string name;
    int bad_model, good_model, slot, id, popped;
    bit expect_bad;
    if ($value$plusargs("bad=%s", text)) split_names(text, names);
    if ($value$plusargs("control=%s", text)) split_names(text, controls);
    if ($value$plusargs("bad_first=%s", text)) split_names(text, first);
    if (names.size() + controls.size() + first.size() == 0)
      names = '{"bad_kind", "bad_kernel", "bad_channels", "bad_capacity", "bad_level"};
    watchdog_limit = 2_000_000 + 1_000_000 * (names.size() + controls.size() + first.size());

    void'(load_image(0, "minimal"));
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    load(0, 0, 0);
    good_model = -1;
    slot = 1;
    id = 1;
    for (int k = 0; k < names.size() + controls.size() + first.size(); k++) begin
      int runs_before, decisions_before, logits_before, hops_before, errors_before;
      int bad_decisions_before;
      if (k < names.size()) begin
        name = names[k];
        bad_model = 1;
        expect_bad = 1'b1;
      end else if (k < names.size() + controls.size()) begin
        name = controls[k-names.size()];
        bad_model = 1;
        expect_bad = 1'b0;
      end else begin
        name = first[k-names.size()-controls.size()];
        bad_model = 0;
        expect_bad = 1'b1;
      end
      if (id >= 16) fail("more images than the model holds");
      if (id >= 16 || load_image(id, name) <= 0) continue;
      if (tvm_dpi_image_status(id) != (expect_bad ? int'(TV_ERR_MODEL_BAD) : 0))
        fail($sformatf("%s: the C model gives status %0d", name, tvm_dpi_image_status(id)));

      // minimal stays in slot 0, and slots 1 and 2 take turns, since the last image's
      // slot is still bound until the new binds take effect
      if (good_model != 1 - bad_model) begin
        good_model = 1 - bad_model;
        model_bad_thresholds(bad_model);
        bind_model(good_model, 0, good_model, 0);
      end
      load(slot, id, 0);
      bind_model(bad_model, slot, bad_model, 0);

      for (int hop = 0; hop < 2; hop++) begin
        string what;
        what = $sformatf("%s as model %0d, hop %0d", name, bad_model, hop);
        runs_before = tvm_dpi_runs_checked();
        decisions_before = decisions_started;
        bad_decisions_before = decisions_of[bad_model];
        logits_before = last_logits_seen;
        hops_before = hops_started;
        errors_before = model_errors_seen;
        run_hops(1);

        // one MODEL_BAD, and the good model alone runs its layers, logits and decision
        if (hops_started - hops_before != 1)
          fail($sformatf("%s: %0d hops started", what, hops_started - hops_before));
        if (model_errors_seen - errors_before != int'(expect_bad))
          fail($sformatf("%s: %0d MODEL_BAD pulses", what, model_errors_seen - errors_before));
        if (tvm_dpi_runs_checked() - runs_before != (expect_bad ? 1 : 2))
          fail($sformatf("%s: %0d model runs checked", what, tvm_dpi_runs_checked() - runs_before));
        if (decisions_started - decisions_before != (expect_bad ? 1 : 2))
          fail($sformatf("%s: %0d decisions", what, decisions_started - decisions_before));
        if (expect_bad && decisions_of[bad_model] != bad_decisions_before)
          fail($sformatf("%s: the bad model made a decision", what));
        if (last_logits_seen - logits_before != (expect_bad ? 1 : 2))
          fail($sformatf("%s: %0d logit sets", what, last_logits_seen - logits_before));

        expect_reg(12'(TV_REG_STATUS),
                   TV_STATUS_BOUND_MASK | TV_STATUS_MODEL0_SLOT_MASK | TV_STATUS_MODEL1_SLOT_MASK,
                   (3 << TV_STATUS_BOUND_POS) |
                   ((bad_model == 0 ? slot : 0) << TV_STATUS_MODEL0_SLOT_POS) |
                   ((bad_model == 1 ? slot : 0) << TV_STATUS_MODEL1_SLOT_POS),
                   {what, ": both models stay bound"});
        if (expect_bad) begin
          expect_error_then_clear(TV_ERR_MODEL_BAD, "MODEL_BAD", what);
        end else begin
          expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, {what, ": no error"});
          expect_reg(12'(TV_REG_IRQ_STATUS), TV_IRQ_ERROR_MASK, 0, {what, ": no ERROR"});
          expect_irq(1'b0, {what, ": no error with ERROR enabled"});
        end
        check_events(popped);
      end
      slot = 3 - slot;
      id++;
    end
  endtask

  // One image with a weight stream error and one good image, +model0=NAME +model1=NAME, for
  // +hops=N hops run one at a time, with thresholds as in the MODEL_BAD tests. With +overlap
  // the failing layer must retire a term before the last write of the layer ahead of it.
  task automatic test_stream_bad();
    string names[2];
    int hops, faulty, faulty_model, events;
    hops = 1;
    events = 0;
    void'($value$plusargs("hops=%d", hops));
    if (!$value$plusargs("model0=%s", names[0]) || !$value$plusargs("model1=%s", names[1]))
      fail("stream test without +model0 and +model1");
    faulty = 0;
    faulty_model = 0;
    for (int m = 0; m < 2; m++) begin
      int layer;
      void'(load_image(m, names[m]));
      layer = tvm_dpi_image_stream_layer(m);
      if (layer >= 0) begin
        faulty++;
        faulty_model = m;
      end
      $display("model %0d: %s, %s", m, names[m],
               layer >= 0 ? $sformatf("stream error in layer %0d", layer) : "no stream error");
    end
    if (faulty != 1) fail($sformatf("%0d images with a stream error, the test needs one", faulty));
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    for (int m = 0; m < 2; m++) load(m, m, 0);
    model_bad_thresholds(faulty_model);
    for (int m = 0; m < 2; m++) bind_model(m, m, m, 0);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error before the first hop");

    // One hop at a time, so that no frame lands on a running hop and the
    // registers show this hop's errors alone
    for (int h = 0; h < hops; h++) begin
      int hops_before, runs_before, stream_before, decisions_before, faulty_decisions_before;
      int popped;
      string what;
      what = $sformatf("hop %0d", h);
      hops_before = hops_started;
      runs_before = tvm_dpi_runs_checked();
      stream_before = stream_errors_seen;
      decisions_before = decisions_started;
      faulty_decisions_before = decisions_of[faulty_model];
      start_stream(64, 160);
      wait_hops(1, 1_200_000);
      pcm_on = 1'b0;
      wait_idle(1_000_000);
      check_perf_registers();

      if (hops_started - hops_before != 1)
        fail($sformatf("%s: %0d hops ran", what, hops_started - hops_before));
      if (tvm_dpi_runs_checked() - runs_before != 2)
        fail($sformatf("%s: %0d model runs delivered their writes, want 2", what,
                       tvm_dpi_runs_checked() - runs_before));
      if (stream_errors_seen - stream_before != faulty)
        fail($sformatf("%s: %0d STREAM_BAD pulses, want %0d", what,
                       stream_errors_seen - stream_before, faulty));
      if (decisions_started - decisions_before != 2 - faulty)
        fail($sformatf("%s: %0d decisions, want %0d", what, decisions_started - decisions_before,
                       2 - faulty));
      if (decisions_of[faulty_model] != faulty_decisions_before)
        fail($sformatf("%s: the model with the stream error made a decision", what));
      expect_reg(12'(TV_REG_STATUS),
                 TV_STATUS_BOUND_MASK | TV_STATUS_MODEL0_SLOT_MASK | TV_STATUS_MODEL1_SLOT_MASK,
                 (3 << TV_STATUS_BOUND_POS) | (0 << TV_STATUS_MODEL0_SLOT_POS) |
                 (1 << TV_STATUS_MODEL1_SLOT_POS), {what, ": both models stay bound"});
      expect_error_then_clear(TV_ERR_STREAM_BAD, "STREAM_BAD", what);
      check_events(popped);
      events += popped;
    end

    if ($test$plusargs("overlap") && tvm_dpi_stream_overlaps() < hops)
      fail($sformatf("the failing layer overlapped the drain ahead of it in %0d of %0d hops",
                     tvm_dpi_stream_overlaps(), hops));
    if (events == 0) fail("the good model made no event, so none was compared");
    $display("stream errors %0d, overlapped drains %0d, events %0d", stream_errors_seen,
             tvm_dpi_stream_overlaps(), events);
  endtask

  // Transfers with no idle cycle between them, each read right behind the access it observes
  task automatic test_apb_back_to_back();
    logic [31:0] data, unused;
    bit error_flag;
    bit [127:0] desc;
    int status, want_hop, want_info, popped;
    apb_gap_max = 0;
    void'(load_image(0, "minimal"));

    // write then read of one register
    expect_reg(12'(TV_REG_ID), 32'hFFFF_FFFF, TV_ID_VALUE, "ID");
    apb_write(12'(TV_REG_DET_CFG), 32'h0000_00A5);
    expect_reg(12'(TV_REG_DET_CFG), 32'hFFFF_FFFF, 32'h0000_00A5, "DET_CFG behind its write");
    apb_write(12'(TV_REG_PREEMPH), 32'h0000_1234);
    apb_access(1'b1, 12'(TV_REG_PREEMPH), 32'h0000_AB00, 4'b0010, unused, error_flag);
    expect_reg(12'(TV_REG_PREEMPH), 32'hFFFF_FFFF, 32'h0000_AB34, "PREEMPH strobe behind a write");
    apb_write(12'(TV_REG_DET_CFG), 32'h0);

    // refused accesses between good ones
    apb_access(1'b0, 12'h3F0, 32'h0, 4'h0, data, error_flag);
    if (!error_flag || data != 0) fail("unmapped read must give PSLVERR and 0");
    expect_reg(12'(TV_REG_ID), 32'hFFFF_FFFF, TV_ID_VALUE, "ID behind an unmapped read");
    apb_access(1'b1, 12'(TV_REG_PREEMPH + 2), 32'h0000_5555, 4'hF, unused, error_flag);
    if (!error_flag) fail("unaligned write must give PSLVERR");
    expect_reg(12'(TV_REG_PREEMPH), 32'hFFFF_FFFF, 32'h0000_AB34, "PREEMPH behind an unaligned write");

    // mel table index steps behind each data access
    apb_write(12'(TV_REG_MEL_TAB_ADDR), 32'd5);
    apb_write(12'(TV_REG_MEL_TAB_DATA), 32'h4000_0A14);
    expect_reg(12'(TV_REG_MEL_TAB_ADDR), 32'hFFFF_FFFF, 32'd6, "MEL_TAB_ADDR behind a table write");
    apb_write(12'(TV_REG_MEL_TAB_ADDR), 32'd5);
    expect_reg(12'(TV_REG_MEL_TAB_DATA), 32'hFFFF_FFFF, 32'h4000_0A14, "table entry read back");
    expect_reg(12'(TV_REG_MEL_TAB_ADDR), 32'hFFFF_FFFF, 32'd6, "MEL_TAB_ADDR behind a table read");

    // a rejected descriptor with STATUS read right behind its push
    push_desc(128'h7);
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_QUEUE_LEVEL_MASK, 1 << TV_STATUS_QUEUE_LEVEL_POS,
               "QUEUE_LEVEL behind a push");
    wait_desc(1, status);
    if (status != int'(TV_ERR_DESC_BAD)) fail("opcode 7 must complete with DESC_BAD");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 1 << TV_ERR_DESC_BAD, "DESC_BAD");
    apb_write(12'(TV_REG_ERR_STATUS), 1 << TV_ERR_DESC_BAD);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "ERR_STATUS behind its clear");
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, 0, "ERR_FIRST behind the clear");
    apb_write(12'(TV_REG_IRQ_STATUS), TV_IRQ_ALL_MASK);
    expect_reg(12'(TV_REG_IRQ_STATUS), 32'hFFFF_FFFF, 0, "IRQ_STATUS behind its clear");

    // a load that gets no read data holds the head while the queue fills
    configure_front_end();
    place_image(0, ImageBase);
    u_mem.r_valid_pct = 0;
    tvm_dpi_desc_load(0, int'(ImageBase), image_bytes[0], 0, desc);
    push_desc(desc);
    apb_read(12'(TV_REG_DESC_DONE), data);
    if ((data & TV_DESC_DONE_COUNT_MASK) != desc_done_seen)
      fail("DESC_DONE moved right behind a push");
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_QUEUE_LEVEL_MASK, 1 << TV_STATUS_QUEUE_LEVEL_POS,
               "QUEUE_LEVEL with the load running");
    for (int k = 0; k < 8; k++) begin
      int want;
      tvm_dpi_desc_thresh(0, k, 0, 0, 0, 0, desc);
      apb_write(12'(TV_REG_DESC0), desc[31:0]);
      apb_write(12'(TV_REG_DESC1), desc[63:32]);
      apb_write(12'(TV_REG_DESC2), desc[95:64]);
      apb_write(12'(TV_REG_DESC3), desc[127:96]);
      apb_access(1'b1, 12'(TV_REG_DESC_PUSH), 32'h0, 4'hF, unused, error_flag);
      apb_read(12'(TV_REG_STATUS), data);
      if (k < 7) begin
        if (error_flag) fail($sformatf("push %0d refused with %0d queued", k + 2, k + 1));
        thresh_expected.push_back({1'b0, 4'(k), 8'd0, 8'd0, 8'd0});
        want = k + 2;
      end else begin
        if (!error_flag) fail("a push into a full queue was accepted");
        want = 8;
      end
      if (int'((data & TV_STATUS_QUEUE_LEVEL_MASK) >> TV_STATUS_QUEUE_LEVEL_POS) != want)
        fail($sformatf("QUEUE_LEVEL %0d behind push %0d, want %0d",
                       (data & TV_STATUS_QUEUE_LEVEL_MASK) >> TV_STATUS_QUEUE_LEVEL_POS, k + 2,
                       want));
    end
    u_mem.r_valid_pct = 70;
    wait_desc(8, status);
    if (status != 0) fail($sformatf("last queued threshold: status %0d", status));
    slot_image[0] = 0;
    for (int k = 0; k < 7; k++) tvm_dpi_thresh(0, k, 0, 0, 0);
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_SLOT_VALID_MASK | TV_STATUS_QUEUE_LEVEL_MASK, 32'h1,
               "slot 0 valid, queue empty");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error from the queued descriptors");

    // STATUS polled without a gap while a hop runs
    bind_model(0, 0, 0, 0);
    start_stream(64, 160);
    wait_hops(1, 600_000);
    for (int k = 0; k < 2000 && hop_running; k++)
      expect_reg(12'(TV_REG_STATUS),
                 TV_STATUS_SLOT_VALID_MASK | TV_STATUS_QUEUE_LEVEL_MASK | TV_STATUS_BOUND_MASK |
                 TV_STATUS_PENDING_MASK | TV_STATUS_MODEL0_SLOT_MASK,
                 32'h1 | (1 << TV_STATUS_BOUND_POS), "STATUS during a hop");
    pcm_on = 1'b0;
    wait_idle(400_000);

    // each pop followed directly by reads of the new head
    if (tvm_dpi_event_count() < 2) fail("the test needs at least two events");
    expect_reg(12'(TV_REG_EVENT_COUNT), TV_EVENT_COUNT_MASK, tvm_dpi_event_count(), "EVENT_COUNT");
    popped = 0;
    while (tvm_dpi_event_count() > 0) begin
      logic [31:0] head_hop, head_info, count;
      apb_read(12'(TV_REG_EVENT_HOP), head_hop);
      apb_read(12'(TV_REG_EVENT_INFO), head_info);
      void'(tvm_dpi_event_peek(want_hop, want_info));
      if (head_hop != want_hop || head_info != want_info)
        fail($sformatf("event %0d: hop %0d info %h, want hop %0d info %h", popped, head_hop,
                       head_info, want_hop, want_info));
      apb_write(12'(TV_REG_EVENT_POP), 32'h0);

      // The model sees the pop one cycle after the access, before the first read ends
      if (popped % 2 == 0) begin
        apb_read(12'(TV_REG_EVENT_COUNT), count);
        apb_read(12'(TV_REG_EVENT_INFO), head_info);
        void'(tvm_dpi_event_peek(want_hop, want_info));
        if (int'(count & TV_EVENT_COUNT_MASK) != tvm_dpi_event_count())
          fail($sformatf("EVENT_COUNT %0d behind pop %0d, want %0d", count & TV_EVENT_COUNT_MASK,
                         popped, tvm_dpi_event_count()));
        if (head_info != want_info)
          fail($sformatf("EVENT_INFO %h behind pop %0d, want %h", head_info, popped, want_info));
      end else begin
        apb_read(12'(TV_REG_EVENT_INFO), head_info);
        apb_read(12'(TV_REG_EVENT_HOP), head_hop);
        void'(tvm_dpi_event_peek(want_hop, want_info));
        if (head_info != want_info || head_hop != want_hop)
          fail($sformatf("EVENT_INFO %h EVENT_HOP %0d behind pop %0d, want %h and %0d", head_info,
                         head_hop, popped, want_info, want_hop));
      end
      popped++;
    end
    expect_reg(12'(TV_REG_EVENT_COUNT), TV_EVENT_COUNT_MASK, 0, "events left");
    apb_write(12'(TV_REG_EVENT_POP), 32'h0);
    expect_reg(12'(TV_REG_EVENT_COUNT), TV_EVENT_COUNT_MASK, 0, "pop of an empty FIFO");
    apb_write(12'(TV_REG_IRQ_STATUS), TV_IRQ_EVENT_MASK);
    expect_reg(12'(TV_REG_IRQ_STATUS), TV_IRQ_EVENT_MASK, 0, "EVENT behind its clear");

    if (apb_back_to_back < 100)
      fail($sformatf("only %0d of %0d transfers were back to back", apb_back_to_back,
                     apb_transfers));
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] unused;
    bit error_flag;
    int accepted;
    expect_reg(12'(TV_REG_ID), 32'hFFFF_FFFF, TV_ID_VALUE, "ID");
    expect_reg(12'(TV_REG_CTRL), 32'hFFFF_FFFF, TV_CTRL_ZERO_SKIP_MASK, "CTRL reset");
    expect_reg(12'(TV_REG_PERF_DROPPED), 32'hFFFF_FFFF, 0, "PERF_DROPPED reset");
    expect_reg(12'(TV_REG_STATUS), 32'hFFFF_FFFF,
               (3 << TV_STATUS_MODEL0_SLOT_POS) | (3 << TV_STATUS_MODEL1_SLOT_POS), "STATUS reset");

    // strobes
    apb_write(12'(TV_REG_PREEMPH), 32'h0000_1234);
    apb_access(1'b1, 12'(TV_REG_PREEMPH), 32'h0000_AB00, 4'b0010, unused, error_flag);
    expect_reg(12'(TV_REG_PREEMPH), 32'h0000_FFFF, 32'h0000_AB34, "PREEMPH byte strobe");
    apb_write(12'(TV_REG_DET_CFG), 32'h0000_0053);
    expect_reg(12'(TV_REG_DET_CFG), 32'h0000_00FF, 32'h0000_0053, "DET_CFG");
    apb_write(12'(TV_REG_DET_CFG), 32'h0);

    // RO write ignored, unmapped address rejected
    apb_write(12'(TV_REG_ID), 32'h0);
    expect_reg(12'(TV_REG_ID), 32'hFFFF_FFFF, TV_ID_VALUE, "ID after a write");
    apb_access(1'b0, 12'h3F0, 32'h0, 4'h0, data, error_flag);
    if (!error_flag || data != 0) fail("unmapped read must give PSLVERR and 0");
    apb_access(1'b1, 12'h3F0, 32'hFFFF_FFFF, 4'hF, unused, error_flag);
    if (!error_flag) fail("unmapped write must give PSLVERR");

    // bad opcode
    push_desc(128'h7);
    begin
      int status;
      wait_desc(1, status);
      if (status != int'(TV_ERR_DESC_BAD)) fail("opcode 7 must complete with DESC_BAD");
    end
    expect_reg(12'(TV_REG_ERR_STATUS), (1 << TV_ERR_DESC_BAD), (1 << TV_ERR_DESC_BAD),
               "DESC_BAD sticky");
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, TV_ERR_FIRST_VALID | TV_ERR_DESC_BAD,
               "ERR_FIRST");
    apb_write(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF);
    expect_reg(12'(TV_REG_ERR_FIRST), 32'hFFFF_FFFF, 0, "ERR_FIRST cleared");

    // full queue: a slow load holds the head while we push
    void'(load_image(0, "minimal"));
    place_image(0, ImageBase);
    u_mem.r_valid_pct = 1;
    accepted = 0;
    for (int k = 0; k < 12; k++) begin
      bit [127:0] desc;
      tvm_dpi_desc_load(k % 3, int'(ImageBase), image_bytes[0], 0, desc);
      apb_write(12'(TV_REG_DESC0), desc[31:0]);
      apb_write(12'(TV_REG_DESC1), desc[63:32]);
      apb_write(12'(TV_REG_DESC2), desc[95:64]);
      apb_write(12'(TV_REG_DESC3), desc[127:96]);
      apb_access(1'b1, 12'(TV_REG_DESC_PUSH), 32'h0, 4'hF, unused, error_flag);
      if (!error_flag) accepted++;
    end
    if (accepted != 8) fail($sformatf("%0d descriptors accepted into an 8-deep queue", accepted));
    u_mem.r_valid_pct = 70;
  endtask

  task automatic test_load_errors();
    int status;
    int bursts_before;
    void'(load_image(0, "minimal"));
    void'(load_image(1, "minimal_b"));
    void'(load_image(2, "minimal_b"));
    configure_front_end();
    setup_model(0, 0, 0, 0, 40);
    start_stream(64, 160);
    wait_hops(1, 600_000);

    // SLVERR in the middle of a load into slot 1
    u_mem.error_lo = ImageBase + ImageStride + 32'(image_bytes[1] / 2);
    u_mem.error_hi = u_mem.error_lo + 8;
    load(1, 1, int'(TV_ERR_LOAD_AXI));
    u_mem.error_lo = 32'hFFFF_FFFF;
    u_mem.error_hi = 32'hFFFF_FFFF;
    if (u_mem.slverr_beats == 0) fail("no SLVERR beat was returned");
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_SLOT_VALID_MASK, 32'h1, "slot 1 invalid after SLVERR");
    expect_reg(12'(TV_REG_ERR_STATUS), (1 << TV_ERR_LOAD_AXI), (1 << TV_ERR_LOAD_AXI),
               "LOAD_AXI");

    // CRC mismatch
    tvm_dpi_image_corrupt(2, image_bytes[2] / 3);
    load(2, 2, int'(TV_ERR_LOAD_CRC));
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_SLOT_VALID_MASK, 32'h1, "slot 2 invalid after CRC");
    expect_reg(12'(TV_REG_ERR_STATUS), (1 << TV_ERR_LOAD_CRC), (1 << TV_ERR_LOAD_CRC),
               "LOAD_CRC");

    // load into the bound slot: rejected before any bus traffic
    bursts_before = u_mem.bursts;
    load(0, 1, int'(TV_ERR_LOAD_BUSY));
    if (u_mem.bursts != bursts_before) fail("a rejected load issued AXI reads");
    slot_image[0] = 0;

    // bind to the invalid slot
    begin
      bit [127:0] desc;
      tvm_dpi_desc_bind(1, 1, 0, 0, 0, 0, desc);
      push_desc(desc);
      wait_desc(1, status);
      if (status != int'(TV_ERR_BIND_INVALID)) fail("bind to an invalid slot must fail");
    end

    // a good load, then both models
    load(1, 1, 0);
    for (int c = 0; c < 16; c++) thresh(1, c, 40, 30, 250);
    bind_model(1, 1, 1, 0);
    wait_hops(2, 600_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    if (tvm_dpi_runs_checked() < 3) fail("models did not keep running");
    apb_write(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF);
    check_events(status);
  endtask

  // Pushes one bind and records it in the model only when the block accepts it
  task automatic bind_expect(input int model, input int slot, input int chan, input int replace,
                             input int at_hop, input int want_status);
    bit [127:0] desc;
    int status;
    tvm_dpi_desc_bind(model, slot, chan, replace, at_hop, 0, desc);
    push_desc(desc);
    wait_desc(1, status);
    if (status != want_status)
      fail($sformatf("bind model %0d slot %0d replace %0d: status %0d, want %0d", model, slot,
                     replace, status, want_status));
    if (status == 0) tvm_dpi_bind(model, slot == 3 ? -1 : slot_image[slot], chan, at_hop);
  endtask

  task automatic load_rejected(input int slot, input int id);
    int bursts_before;
    bursts_before = u_mem.bursts;
    load(slot, id, int'(TV_ERR_LOAD_BUSY));
    if (u_mem.bursts != bursts_before)
      fail($sformatf("rejected load into slot %0d issued %0d AXI bursts", slot,
                     u_mem.bursts - bursts_before));
  endtask

  task automatic expect_error(input int code, input string what);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 1 << code, what);
    apb_write(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF);
  endtask

  // Second bind for a running model, load protection, then a failed load and its queued bind
  task automatic test_binds();
    logic [31:0] data;
    int status;
    int unsigned hop;
    bit [127:0] desc;
    void'(load_image(0, "minimal"));
    void'(load_image(1, "minimal_b"));
    void'(load_image(2, "mixed"));
    void'(load_image(3, "minimal_corner"));
    configure_front_end();
    load(1, 1, 0);
    load(2, 2, 0);
    setup_model(0, 0, 0, 0, -1);
    start_stream(64, 160);
    wait_hops(1, 600_000);

    // first pending bind, far ahead
    apb_read(12'(TV_REG_HOP), data);
    hop = data;
    bind_expect(0, 1, 0, 0, int'(hop + 1_000_000), 0);
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_PENDING_MASK, 1 << TV_STATUS_PENDING_POS,
               "model 0 pending");

    // second bind without REPLACE leaves no trace
    bind_expect(0, 2, 0, 0, int'(hop + 2), int'(TV_ERR_BIND_PENDING));
    expect_error(int'(TV_ERR_BIND_PENDING), "BIND_PENDING");
    load_rejected(1, 1);
    expect_error(int'(TV_ERR_LOAD_BUSY), "LOAD_BUSY for the pending slot");
    load(2, 2, 0);
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "slot 2 free after BIND_PENDING");

    // stop the stream so the replacing bind cannot fall due before STATUS is read
    pcm_on = 1'b0;
    wait_idle(400_000);
    apb_read(12'(TV_REG_HOP), data);
    hop = data;
    bind_expect(0, 2, 0, 1, int'(hop + 2), 0);
    load(1, 3, 0);
    load_rejected(2, 2);
    expect_error(int'(TV_ERR_LOAD_BUSY), "LOAD_BUSY for the replacing slot");
    expect_reg(12'(TV_REG_STATUS),
               TV_STATUS_SLOT_VALID_MASK | TV_STATUS_BOUND_MASK | TV_STATUS_PENDING_MASK |
               TV_STATUS_MODEL0_SLOT_MASK | TV_STATUS_MODEL1_SLOT_MASK,
               (7 << TV_STATUS_SLOT_VALID_POS) | (1 << TV_STATUS_BOUND_POS) |
               (1 << TV_STATUS_PENDING_POS) | (0 << TV_STATUS_MODEL0_SLOT_POS) |
               (3 << TV_STATUS_MODEL1_SLOT_POS), "replacing bind pending");

    // the bind falls due and model 0 moves to the mixed image in slot 2
    start_stream(64, 160);
    wait_hops(4, 1_200_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    expect_reg(12'(TV_REG_STATUS),
               TV_STATUS_BOUND_MASK | TV_STATUS_PENDING_MASK | TV_STATUS_MODEL0_SLOT_MASK,
               (1 << TV_STATUS_BOUND_POS) | (2 << TV_STATUS_MODEL0_SLOT_POS), "model 0 on slot 2");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error after the bind");
    if (tvm_dpi_runs_checked() < 5) fail("model 0 did not run on both images");

    // SLVERR load with its bind queued right behind it
    place_image(1, ImageBase + ImageStride);
    u_mem.error_lo = ImageBase + ImageStride + 32'(image_bytes[1] / 2);
    u_mem.error_hi = u_mem.error_lo + 8;
    u_mem.r_valid_pct = 10;
    tvm_dpi_desc_load(1, int'(ImageBase + ImageStride), image_bytes[1], 0, desc);
    push_desc(desc);
    tvm_dpi_desc_bind(1, 1, 1, 0, 0, 0, desc);
    push_desc(desc);
    apb_read(12'(TV_REG_DESC_DONE), data);
    if ((data & TV_DESC_DONE_COUNT_MASK) != desc_done_seen)
      fail("the load finished before its bind was queued");
    wait_desc(2, status);
    u_mem.r_valid_pct = 70;
    u_mem.error_lo = 32'hFFFF_FFFF;
    u_mem.error_hi = 32'hFFFF_FFFF;
    slot_image[1] = -1;
    if (status != int'(TV_ERR_BIND_INVALID))
      fail($sformatf("bind behind a failed load: status %0d, want BIND_INVALID", status));
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF,
               (1 << TV_ERR_LOAD_AXI) | (1 << TV_ERR_BIND_INVALID), "LOAD_AXI and BIND_INVALID");
    apb_write(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF);
    expect_reg(12'(TV_REG_STATUS),
               TV_STATUS_SLOT_VALID_MASK | TV_STATUS_BOUND_MASK | TV_STATUS_PENDING_MASK,
               (5 << TV_STATUS_SLOT_VALID_POS) | (1 << TV_STATUS_BOUND_POS),
               "slot 1 invalid, nothing pending");

    // the retry goes through and model 1 runs from slot 1
    load(1, 1, 0);
    bind_expect(1, 1, 1, 0, 0, 0);
    start_stream(64, 160);
    wait_hops(2, 800_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    expect_reg(12'(TV_REG_STATUS),
               TV_STATUS_BOUND_MASK | TV_STATUS_PENDING_MASK | TV_STATUS_MODEL0_SLOT_MASK |
               TV_STATUS_MODEL1_SLOT_MASK,
               (3 << TV_STATUS_BOUND_POS) | (2 << TV_STATUS_MODEL0_SLOT_POS) |
               (1 << TV_STATUS_MODEL1_SLOT_POS), "both models bound");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error after the retry");
    check_events(status);
  endtask

  // Input level (2, 2) with two stride-2 layers, so every sub-plane has a 32-byte tail
  task automatic test_tail_layout();
    void'(load_image(0, "tail"));
    configure_front_end();
    setup_model(0, 0, 0, 0, -1);
    start_stream(64, 160);
    wait_hops(3, 900_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    if (tvm_dpi_runs_checked() < 3) fail("the tail model did not run three times");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error");
  endtask

  // Reset while each port is busy, then an access in the first cycle after reset
  task automatic test_reset(input string port);
    logic [31:0] data;
    void'(load_image(0, "minimal"));
    configure_front_end();

    if (port == "axi") begin
      bit [127:0] desc;
      int status;
      int gap;
      place_image(0, ImageBase);
      u_mem.r_valid_pct = 5;
      tvm_dpi_desc_load(0, int'(ImageBase), image_bytes[0], 0, desc);
      push_desc(desc);
      while (u_mem.queue.size() < 2) @(posedge clk);
      repeat ($urandom_range(0, 30)) @(posedge clk);
      reset_block(3);
      u_mem.r_valid_pct = 70;

      // the load descriptor goes in from the first cycle after reset
      gap = apb_gap_max;
      apb_gap_max = 0;
      push_desc(desc);
      apb_gap_max = gap;
      wait_desc(1, status);
      if (status != 0) fail("load after reset failed");
      slot_image[0] = 0;
    end else if (port == "apb") begin
      // the reset falls in the access phase of the write
      logic [31:0] unused;
      bit error_flag;
      int gap;
      gap = apb_gap_max;
      apb_gap_max = 0;
      fork
        apb_access(1'b1, 12'(TV_REG_PREEMPH), 32'h0000_7777, 4'hF, unused, error_flag);
        begin
          @(posedge clk);
          @(posedge clk);
          rst_n <= 1'b0;
        end
      join
      apb_gap_max = gap;
      reset_block(2);
      #1;
      apb_lock = 1'b1;
      psel = 1'b1;
      paddr = 12'(TV_REG_ID);
      pwrite = 1'b0;
      @(posedge clk);
      #1;
      penable = 1'b1;
      do @(posedge clk); while (!pready);
      if (prdata != TV_ID_VALUE || pslverr) fail("ID read in the first cycle after reset");
      #1;
      psel = 1'b0;
      penable = 1'b0;
      apb_lock = 1'b0;
      expect_reg(12'(TV_REG_PREEMPH), 32'hFFFF_FFFF, 0, "PREEMPH after reset");
    end else begin
      setup_model(0, 0, 0, 0, -1);
      start_stream(64, 160);
      wait_hops(1, 600_000);
      // early in the hop with a PCM beat offered (engine), or inside layer 0 (layer)
      if (port == "engine") begin
        while (!u_dut.sched_busy) @(posedge clk);
        while (!tvalid) @(posedge clk);
      end else if (port == "layer") begin
        while (!u_dut.sched_busy) @(posedge clk);
        repeat ($urandom_range(100, 400)) @(posedge clk);
      end else begin
        repeat (3000) @(posedge clk);
        while (!tvalid) @(posedge clk);
      end
      if (port != "pcm" && !u_dut.sched_busy) fail("the hop ended before the reset");
      pcm_on = 1'b0;
      reset_block(2);
      // tvalid stays high into the first cycle after reset; RUN is 0 so nothing is taken
      tvalid <= 1'b1;
      @(posedge clk);
      if (tready) fail("tready high with RUN = 0 after reset");
      tvalid <= 1'b0;
    end

    // everything works again
    configure_front_end();
    if (port == "axi") begin
      bind_model(0, 0, 0, 0);
    end else begin
      setup_model(0, 0, 0, 0, -1);
    end
    start_stream(64, 160);
    wait_hops(2, 600_000);
    pcm_on = 1'b0;
    wait_idle(400_000);
    if (tvm_dpi_runs_checked() < 2) fail("no model run checked after reset");
    begin
      int popped;
      check_events(popped);
    end
    apb_read(12'(TV_REG_ERR_STATUS), data);
    if (data != 0) fail($sformatf("ERR_STATUS %h after reset test", data));
  endtask

  // +busy=0 prints the column-busy table without holding the layers to their targets
  int busy_enforce = 1;

  // Cycles and column use of the reference model
  task automatic test_perf(input int hops, input int models);
    for (int m = 0; m < models; m++) begin
      string name;
      name = "reference_0";
      if (m == 0) void'($value$plusargs("model0=%s", name));
      else if (!$value$plusargs("model1=%s", name)) name = "reference_1";
      void'(load_image(m, name));
    end
    configure_front_end();
    for (int m = 0; m < models; m++) setup_model(m, m, m, m, -1);
    // one hop at a time so no frame lands on a running hop
    for (int h = 0; h < hops; h++) begin
      start_stream(40, 60);
      wait_hops(1, 800_000);

      // during the hop, PCM at the minimum spacing must never see TREADY low
      repeat (400) @(posedge clk);
      start_stream(1800, 1900);
      pcm_expect_ready = 1'b1;
      wait_idle(1_000_000);
      pcm_expect_ready = 1'b0;
      pcm_on = 1'b0;
      check_perf_registers();
      if (tvm_dpi_runs_checked() < (h + 1) * models)
        fail($sformatf("%0d model runs checked after %0d hops", tvm_dpi_runs_checked(), h + 1));
      if (tvm_dpi_busy_report(busy_enforce) > 0) fail("column busy below target");
      if (models == 1 && $test$plusargs("ratio") &&
          real'(last_hop_cycles) > 1.15 * real'(tvm_dpi_hop_terms()))
        fail($sformatf("hop took %0d cycles for %0d terms, over 1.15 x", last_hop_cycles,
                       tvm_dpi_hop_terms()));
      if (models == 2 && last_hop_cycles > 450000)
        fail($sformatf("two models took %0d cycles", last_hop_cycles));
    end
  endtask

  // Streaming models

  // Paced PCM holds back the last sample of a frame until the hop of the frame before it has
  // ended. A hop then lasts as long as its engine work, and no frame lands on a running hop.
  // The frame numbered overrun_frame ends instead while the hop of the frame before it runs.
  // With overrun_delay set, that frame's last sample waits instead until overrun_delay cycles
  // after the last sample of the frame before it, so that the frame lands at a chosen point.
  longint overrun_frame = -1;
  longint overrun_delay = 0;

  task automatic pace_frame();
    longint start;
    bit land;
    if (pcm_sent % 256 != 255) return;
    land = pcm_sent / 256 == overrun_frame;
    start = cycle;
    while (rst_n && pcm_on && (land && overrun_delay > 0 ? cycle < frame_end_cycle + overrun_delay :
                               frames_seen < pcm_sent / 256 || hop_running != land)) begin
      if (cycle - start > 1_000_000) begin
        fail($sformatf("frame %0d did not end its hop", pcm_sent / 256 - 1));
        return;
      end
      @(posedge clk);
    end
  endtask

  function automatic int image_warmup(input int id);
    return tvm_dpi_image_byte(id, 10) | (tvm_dpi_image_byte(id, 11) << 8);
  endfunction

  function automatic bit image_streams(input int id);
    return 1'(tvm_dpi_image_byte(id, 7));
  endfunction

  function automatic int image_classes(input int id);
    return tvm_dpi_image_byte(id, 5);
  endfunction

  // A bind pushed while the engine is quiet and no PCM flows, so it falls due at the next
  // frame, whose hop is one past the HOP register. A bind the block must refuse changes
  // nothing here.
  task automatic bind_at_next_frame(input int model, input int slot, input int chan,
                                    input bit fits);
    logic [31:0] hop;
    if (pcm_on || hop_running) fail("bind at the next frame pushed with the stream running");
    apb_read(12'(TV_REG_HOP), hop);
    bind_model(model, slot, chan, 0);
    if (!fits) begin
      $display("bind model %0d to slot %0d at hop %0d, to be refused", model, slot, hop + 1);
      return;
    end
    $display("bind model %0d to slot %0d at hop %0d", model, slot, hop + 1);
    if (trace) $fdisplay(trace, "bind %0d %0d %0d", model, slot, hop + 1);
    model_streams[model] = slot != 3 && image_streams(slot_image[slot]);
    model_warmup[model] = model_streams[model] ? image_warmup(slot_image[slot]) : 0;
    stream_start[model] = int'(hop) + 1;
    event_floor[model] = stream_start[model] + model_warmup[model];
    first_event_hop[model] = -1;
  endtask

  // With ON = 0 every class turns on at the first decision of a stream, so the first event of
  // the stream must come exactly at the end of its warm-up, in the hop the C model decides
  task automatic check_first_decision(input int model, input string what);
    if (first_event_hop[model] != event_floor[model])
      fail($sformatf("%s: first event of model %0d at hop %0d, want %0d (start %0d, WARMUP %0d)",
                     what, model, first_event_hop[model], event_floor[model], stream_start[model],
                     model_warmup[model]));
    else
      $display("%s: first decision of model %0d at hop %0d, %0d hops after its stream start",
               what, model, first_event_hop[model], first_event_hop[model] - stream_start[model]);
  endtask

  task automatic stream_thresholds(input int model, input int on, input int off,
                                   input int refractory);
    for (int c = 0; c < 16; c++) thresh(model, c, on, off, refractory);
  endtask

  // Paced PCM until `count` more hops have started, then a quiet engine. +pace_min=N and
  // +pace_max=N set the sample gaps, 8 to 24 cycles by default.
  int pace_min = 8, pace_max = 24;

  task automatic run_paced(input int count);
    int stall_pct;
    stall_pct = pcm_stall_pct;
    pcm_stall_pct = 0;
    pcm_pace = 1'b1;
    start_stream(pace_min, pace_max);
    wait_hops(count, 400_000 * longint'(count));
    pcm_on = 1'b0;
    wait_idle(1_000_000);
    pcm_pace = 1'b0;
    pcm_stall_pct = stall_pct;
  endtask

  // Hops in stretches of stretch_hops, with the events popped after each stretch
  int stretch_hops = 16;

  // With measure_every, every hop runs as a measured hop and is held to 450,000 cycles
  bit measure_every = 1'b0;
  longint measured_max = 0;
  int measured_hops = 0;

  task automatic run_stream_hops(input int count, inout int events);
    int popped;
    for (int done = 0; done < count; done += stretch_hops) begin
      if (!measure_every) begin
        run_paced(count - done < stretch_hops ? count - done : stretch_hops);
      end else begin
        for (int k = 0; k < stretch_hops && done + k < count; k++) begin
          measured_hop();
          measured_hops++;
          if (last_hop_cycles > measured_max) measured_max = last_hop_cycles;
          if (last_hop_cycles > 450000)
            fail($sformatf("hop %0d took %0d cycles from frame-ready, over 450,000", hop_number,
                           last_hop_cycles));
        end
      end
      check_events(popped);
      events += popped;
    end
  endtask

  // One hop alone, with PCM at the minimum spacing while it runs
  task automatic measured_hop();
    pcm_pace = 1'b1;
    pcm_stall_pct = 0;
    start_stream(40, 60);
    wait_hops(1, 800_000);
    repeat (400) @(posedge clk);
    start_stream(1800, 1900);
    pcm_expect_ready = 1'b1;
    wait_idle(1_000_000);
    pcm_expect_ready = 1'b0;
    pcm_on = 1'b0;
    pcm_pace = 1'b0;
    pcm_stall_pct = 2;
  endtask

  // Streaming networks on one or both models: +model0=NAME, +model1=NAME, +hops=N (warm-up
  // plus 8 by default), +on=N for the thresholds of every class (OFF is 10 below ON, and
  // +on=-1 leaves them at reset), +rebind_at=N restarts model 0 after N hops, +swap exchanges
  // the two images and runs the hops again, +warmup=N checks model 0's WARMUP field, +causal
  // needs the model's comparison of the stream with its full-mode run of the causal network
  // at every hop.
  // +perf ends with a hop that runs every layer and a copy and FC hop, measured alone, and
  // +ratio holds them to 1.15 times the terms and to 2,000 cycles. +on1=N gives model 1 its
  // own thresholds, +measured measures every hop and +first_decision checks model 0's first
  // event of each stream.
  task automatic test_stream_run();
    string names[2];
    int models, hops, on, on1, rebind_at, want_warmup, warmup_max, events, runs_before, hops_before;
    bit perf, swap, first_decision;
    logic [31:0] data;
    models = 0;
    hops = -1;
    on = 20;
    rebind_at = 0;
    want_warmup = -1;
    if ($value$plusargs("model0=%s", names[0])) models = 1;
    if (models == 1 && $value$plusargs("model1=%s", names[1])) models = 2;
    if (models == 0) begin
      fail("stream test without +model0");
      return;
    end
    void'($value$plusargs("hops=%d", hops));
    void'($value$plusargs("on=%d", on));
    on1 = on;
    void'($value$plusargs("on1=%d", on1));
    void'($value$plusargs("rebind_at=%d", rebind_at));
    void'($value$plusargs("warmup=%d", want_warmup));
    perf = $test$plusargs("perf");
    swap = models == 2 && $test$plusargs("swap");
    measure_every = $test$plusargs("measured");
    first_decision = $test$plusargs("first_decision");
    if (first_decision && on != 0) fail("+first_decision needs +on=0");

    warmup_max = 0;
    for (int m = 0; m < models; m++) begin
      if (load_image(m, names[m]) <= 0) return;
      if (tvm_dpi_image_status(m) != 0)
        fail($sformatf("%s: the C model gives status %0d", names[m], tvm_dpi_image_status(m)));
      if (image_streams(m) && image_warmup(m) > warmup_max) warmup_max = image_warmup(m);
      $display("model %0d: %s, %s", m, names[m],
               image_streams(m) ? $sformatf("streaming, warm-up %0d hops", image_warmup(m)) :
               "full recompute");
    end
    if (want_warmup >= 0 && image_warmup(0) != want_warmup)
      fail($sformatf("%s has WARMUP %0d, want %0d", names[0], image_warmup(0), want_warmup));
    if (hops < 0) hops = warmup_max + 8;
    watchdog_limit = 2_000_000 + 150_000 * longint'(models) *
        longint'(hops * (swap ? 2 : 1) + rebind_at + (perf ? 4 : 0));

    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK);
    configure_front_end();
    for (int m = 0; m < models; m++) begin
      int level;
      level = m == 1 ? on1 : on;
      load(m, m, 0);
      if (level >= 0) stream_thresholds(m, level, level > 10 ? level - 10 : 0, 250);
    end
    for (int m = 0; m < models; m++) bind_at_next_frame(m, m, m, 1'b1);
    events = 0;
    runs_before = tvm_dpi_runs_checked();
    hops_before = hops_started;

    // an odd rebind_at restarts model 0 on an odd hop of its stream
    if (rebind_at > 0) begin
      run_stream_hops(rebind_at, events);
      if (first_decision) check_first_decision(0, "first stream");
      bind_at_next_frame(0, 0, 0, 1'b1);
    end
    run_stream_hops(hops, events);
    if (first_decision) check_first_decision(0, rebind_at > 0 ? "second stream" : "stream");
    if (swap) begin
      bind_at_next_frame(0, 1, 0, 1'b1);
      bind_at_next_frame(1, 0, 1, 1'b1);
      run_stream_hops(hops, events);
    end

    // a hop that runs every layer of model 0's network, then a hop of copy and FC
    if (perf) begin
      apb_read(12'(TV_REG_HOP), data);
      if ((int'(data) + 1 - stream_start[0]) % 2 != 0) run_stream_hops(1, events);
      for (int k = 0; k < 2; k++) begin
        int popped;
        measured_hop();
        check_perf_registers();
        if (k == 0 && tvm_dpi_busy_report(busy_enforce) > 0) fail("column busy below target");
        if (k == 1) void'(tvm_dpi_busy_report(0));
        $display("%s hop: %0d cycles for %0d terms", k == 0 ? "every-layer" : "copy and FC",
                 last_hop_cycles, tvm_dpi_hop_terms());
        if ($test$plusargs("ratio") && k == 0 &&
            real'(last_hop_cycles) > 1.15 * real'(tvm_dpi_hop_terms()))
          fail($sformatf("hop with every layer took %0d cycles for %0d terms, over 1.15 x",
                         last_hop_cycles, tvm_dpi_hop_terms()));
        if ($test$plusargs("ratio") && k == 1 && last_hop_cycles > 2000)
          fail($sformatf("copy and FC hop took %0d cycles, over 2,000", last_hop_cycles));
        if (models == 2 && last_hop_cycles > 450000)
          fail($sformatf("two models took %0d cycles", last_hop_cycles));
        check_events(popped);
        events += popped;
      end
    end

    if (tvm_dpi_runs_checked() - runs_before != (hops_started - hops_before) * models)
      fail($sformatf("%0d model runs checked in %0d hops of %0d models",
                     tvm_dpi_runs_checked() - runs_before, hops_started - hops_before, models));
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error");
    if (on >= 0 && on <= 20 && hops > warmup_max && events == 0)
      fail("no event after the warm-up, so none was compared");
    if ($test$plusargs("causal") && tvm_dpi_stream_checks() < hops)
      fail($sformatf("%0d comparisons with the causal network in %0d hops",
                     tvm_dpi_stream_checks(), hops));
    $display("hops %0d, model runs checked %0d, events %0d, warm-up decisions %0d, causal checks %0d",
             hops_started - hops_before, tvm_dpi_runs_checked() - runs_before, events,
             tvm_dpi_warm_decisions(), tvm_dpi_stream_checks());
    if (measure_every)
      $display("measured hops %0d, longest %0d cycles from frame-ready, target 450000, %s",
               measured_hops, measured_max, measured_max <= 450000 ? "pass" : "fail");
  endtask

  // STATUS bindings of both models after a refused bind, then BIND_INVALID alone
  task automatic expect_refused(input int slot0, input int slot1, input string what);
    expect_reg(12'(TV_REG_STATUS),
               TV_STATUS_BOUND_MASK | TV_STATUS_PENDING_MASK | TV_STATUS_MODEL0_SLOT_MASK |
               TV_STATUS_MODEL1_SLOT_MASK,
               (3 << TV_STATUS_BOUND_POS) | (slot0 << TV_STATUS_MODEL0_SLOT_POS) |
               (slot1 << TV_STATUS_MODEL1_SLOT_POS), {what, ": bindings kept"});
    expect_error_then_clear(TV_ERR_BIND_INVALID, "BIND_INVALID", what);
  endtask

  // The full reference model (640 words in each buffer) and the streaming reference network
  // never fit together, so whichever is bound second is refused and both models run on
  task automatic test_stream_refused();
    int events, runs_before, hops_before;
    void'(load_image(0, "reference_0"));
    void'(load_image(1, "mixed"));
    void'(load_image(2, "stream_ref_0"));
    watchdog_limit = 8_000_000;
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK);
    configure_front_end();
    for (int slot = 0; slot < 3; slot++) load(slot, slot, 0);
    stream_thresholds(0, 20, 10, 250);
    stream_thresholds(1, 20, 10, 250);
    bind_at_next_frame(0, 0, 0, 1'b1);
    bind_at_next_frame(1, 1, 1, 1'b1);
    runs_before = tvm_dpi_runs_checked();
    hops_before = hops_started;
    events = 0;
    run_stream_hops(1, events);

    // streaming bind beside the full reference model
    bind_at_next_frame(1, 2, 1, 1'b0);
    run_stream_hops(1, events);
    expect_refused(0, 1, "streaming bind beside the full reference model");

    // the streaming network moves in beside the small full model
    bind_at_next_frame(0, 2, 0, 1'b1);
    run_stream_hops(2, events);
    expect_reg(12'(TV_REG_STATUS), TV_STATUS_MODEL0_SLOT_MASK | TV_STATUS_MODEL1_SLOT_MASK,
               (2 << TV_STATUS_MODEL0_SLOT_POS) | (1 << TV_STATUS_MODEL1_SLOT_POS),
               "streaming model beside the small full model");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "small full model fits");

    // full reference bind beside the streaming model, whose stream goes on
    bind_at_next_frame(1, 0, 1, 1'b0);
    run_stream_hops(3, events);
    expect_refused(2, 1, "full reference bind beside the streaming model");

    // both due at one frame: model 0's full bind is checked first and fits, then model 1's
    // streaming bind meets the full reference model
    bind_at_next_frame(0, 0, 0, 1'b1);
    bind_at_next_frame(1, 2, 1, 1'b0);
    run_stream_hops(1, events);
    expect_refused(0, 1, "streaming bind due with a full bind of model 0");

    if (tvm_dpi_runs_checked() - runs_before != 2 * (hops_started - hops_before))
      fail($sformatf("%0d model runs checked in %0d hops of two models",
                     tvm_dpi_runs_checked() - runs_before, hops_started - hops_before));
    if (events == 0) fail("no event, so none was compared");
    if (tvm_dpi_bind_refusals() != 3)
      fail($sformatf("the C model refused %0d binds, want 3", tvm_dpi_bind_refusals()));
    $display("hops %0d, events %0d", hops_started - hops_before, events);
  endtask

  // Every class turns on at its first decision and stays on (ON = OFF = REFRACTORY = 0), so
  // each stream start gives exactly one event per class once its warm-up is over
  task automatic expect_stream_events(input int want, input string what);
    int popped;
    check_events(popped);
    if (popped != want) fail($sformatf("%s: %0d events, want %0d", what, popped, want));
  endtask

  // A restart by overrun clears the detector of a streaming model with every class on, and
  // STREAM_BAD and MODEL_BAD of the other streaming model leave this one alone
  task automatic test_stream_restart();
    int classes, overruns_before;
    void'(load_image(0, "stream_small"));
    void'(load_image(1, "stream_ref_0"));
    void'(load_image(2, "stream_small_short"));
    void'(load_image(3, "bad_stream_pad"));
    if (tvm_dpi_image_stream_layer(2) < 0) fail("stream_small_short has no stream error");
    if (tvm_dpi_image_status(3) != int'(TV_ERR_MODEL_BAD)) fail("bad_stream_pad passes the rules");
    classes = image_classes(0);
    watchdog_limit = 8_000_000;
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    for (int slot = 0; slot < 3; slot++) load(slot, slot, 0);
    stream_thresholds(0, 0, 0, 0);
    stream_thresholds(1, 0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    run_paced(model_warmup[0] + 3);
    expect_stream_events(classes, "first stream of model 0");

    // The reference network beside it makes the hops long enough for an overrun. PCM then
    // comes as fast as the block takes it until a frame lands on a running hop.
    bind_at_next_frame(1, 1, 1, 1'b1);
    run_paced(2);
    overruns_before = overruns_seen;
    start_stream(1, 4);
    while (overruns_seen == overruns_before && cycle < watchdog_limit - 2_000_000)
      @(posedge clk);
    pcm_on = 1'b0;
    wait_idle(1_000_000);
    if (overruns_seen == overruns_before) fail("no overrun happened");
    expect_reg(12'(TV_REG_PERF_OVERRUNS), 32'hFFFF_FFFF, 32'(overruns_seen), "PERF_OVERRUNS");
    expect_error_then_clear(TV_ERR_OVERRUN, "OVERRUN", "fast PCM");

    // the restart cleared the classes that were on, so they fire again after the warm-up
    run_paced(model_warmup[0] + 3);
    expect_stream_events(classes, "model 0 after the overrun");

    // weight stream error on model 1 in every hop
    bind_at_next_frame(1, 2, 1, 1'b1);
    for (int hop = 0; hop < 3; hop++) begin
      run_paced(1);
      expect_error_then_clear(TV_ERR_STREAM_BAD, "STREAM_BAD", $sformatf("stream error %0d", hop));
    end

    // layer rule broken on model 1 in every hop
    load(1, 3, 0);
    bind_at_next_frame(1, 1, 1, 1'b1);
    for (int hop = 0; hop < 3; hop++) begin
      run_paced(1);
      expect_error_then_clear(TV_ERR_MODEL_BAD, "MODEL_BAD", $sformatf("bad ring %0d", hop));
    end

    // model 0 kept its stream, so its classes stay on past another warm-up
    bind_at_next_frame(1, 3, 1, 1'b1);
    run_paced(model_warmup[0] + 3);
    expect_stream_events(0, "model 0 beside the failing model");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error at the end");
    $display("overruns %0d, STREAM_BAD %0d, MODEL_BAD %0d", overruns_seen, stream_errors_seen,
             model_errors_seen);
  endtask

  // A streaming model whose odd hops hand over no layer, followed in every hop by a model that
  // fails its header check: +model0=NAME (streaming), +model1=NAME (bad header) and +hops=N
  // (warm-up plus 8 by default). With every class of model 0 on at once, its classes fire
  // exactly once, which they would not if the MODEL_BAD of model 1 restarted its stream.
  task automatic test_stream_bad_header();
    string names[2];
    int hops, layers;
    hops = -1;
    if (!$value$plusargs("model0=%s", names[0]) || !$value$plusargs("model1=%s", names[1])) begin
      fail("stream test without +model0 and +model1");
      return;
    end
    void'($value$plusargs("hops=%d", hops));
    for (int m = 0; m < 2; m++) if (load_image(m, names[m]) <= 0) return;
    if (!image_streams(0) || tvm_dpi_image_status(0) != 0)
      fail($sformatf("%s is not a legal streaming image", names[0]));
    if (tvm_dpi_image_status(1) != int'(TV_ERR_MODEL_BAD))
      fail($sformatf("%s: the C model gives status %0d", names[1], tvm_dpi_image_status(1)));
    layers = tvm_dpi_image_byte(0, 4);
    if (hops < 0) hops = image_warmup(0) + 8;
    watchdog_limit = 2_000_000 + 400_000 * longint'(hops);

    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    for (int m = 0; m < 2; m++) load(m, m, 0);
    stream_thresholds(0, 0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    bind_at_next_frame(1, 1, 1, 1'b1);

    // even hops of the stream run every layer and decide, odd hops hand over nothing
    for (int hop = 0; hop < hops; hop++) begin
      int runs_before, taken_before, decisions_before;
      string what;
      what = $sformatf("hop %0d", hop);
      runs_before = tvm_dpi_runs_checked();
      taken_before = layers_taken;
      decisions_before = decisions_of[0];
      run_paced(1);
      if (tvm_dpi_runs_checked() - runs_before != (hop % 2 == 0 ? 1 : 0))
        fail($sformatf("%s: %0d model runs checked", what, tvm_dpi_runs_checked() - runs_before));
      if (layers_taken - taken_before != (hop % 2 == 0 ? layers : 0))
        fail($sformatf("%s: %0d layers handed over", what, layers_taken - taken_before));
      if (decisions_of[0] - decisions_before != (hop % 2 == 0 ? 1 : 0))
        fail($sformatf("%s: %0d decisions", what, decisions_of[0] - decisions_before));
      if (decisions_of[1] != 0) fail($sformatf("%s: the model with the bad header decided", what));
      expect_error_then_clear(TV_ERR_MODEL_BAD, "MODEL_BAD", what);
    end
    expect_stream_events(image_classes(0), "model 0 beside the bad header");
    $display("hops %0d, MODEL_BAD %0d, layers handed over %0d", hops, model_errors_seen,
             layers_taken);
  endtask

  // Binds, an unbind and rebinds in mid-stream. With every class on at once, the events show
  // which stream restarted and when.
  task automatic test_stream_binds();
    int small_classes, s2r3_classes;
    logic [31:0] hop;
    void'(load_image(0, "stream_small"));
    void'(load_image(1, "stream_s2r3"));
    void'(load_image(2, "stream_small_b"));
    small_classes = image_classes(0);
    s2r3_classes = image_classes(1);
    watchdog_limit = 8_000_000;
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK);
    configure_front_end();
    for (int slot = 0; slot < 3; slot++) load(slot, slot, 0);
    stream_thresholds(0, 0, 0, 0);
    stream_thresholds(1, 0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    run_paced(6);

    // model 1 joins in the middle of model 0's warm-up
    bind_at_next_frame(1, 1, 1, 1'b1);
    run_paced(model_warmup[0] + 2 - 6);
    expect_stream_events(small_classes, "model 0 with model 1 bound in its warm-up");
    run_paced(3);

    // unbind model 1 in mid-stream
    bind_at_next_frame(1, 3, 1, 1'b1);
    run_paced(3);
    expect_stream_events(0, "model 0 after the unbind of model 1");

    // both rebound at one frame, model 0 on an odd hop of its stream
    apb_read(12'(TV_REG_HOP), hop);
    if ((int'(hop) + 1 - stream_start[0]) % 2 == 0) run_paced(1);
    bind_at_next_frame(0, 0, 0, 1'b1);
    bind_at_next_frame(1, 1, 1, 1'b1);
    run_paced(model_warmup[1] + 2);
    expect_stream_events(small_classes + s2r3_classes, "both rebound");

    // model 0 moves to another image while model 1 streams on
    bind_at_next_frame(0, 2, 0, 1'b1);
    run_paced(model_warmup[0] + 2);
    expect_stream_events(image_classes(2), "model 0 on its new image");
    expect_reg(12'(TV_REG_STATUS),
               TV_STATUS_BOUND_MASK | TV_STATUS_PENDING_MASK | TV_STATUS_MODEL0_SLOT_MASK |
               TV_STATUS_MODEL1_SLOT_MASK,
               (3 << TV_STATUS_BOUND_POS) | (2 << TV_STATUS_MODEL0_SLOT_POS) |
               (1 << TV_STATUS_MODEL1_SLOT_POS), "final bindings");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error");
  endtask

  // Reset inside a layer of a streaming hop, then a load descriptor from the first cycle after
  // reset. The rings keep their old contents, which the new streams must never read.
  task automatic test_stream_reset();
    int gap, small_classes, s2r3_classes;
    void'(load_image(0, "stream_small"));
    void'(load_image(1, "stream_s2r3"));
    small_classes = image_classes(0);
    s2r3_classes = image_classes(1);
    watchdog_limit = 6_000_000;
    configure_front_end();
    load(0, 0, 0);
    load(1, 1, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    bind_at_next_frame(1, 1, 1, 1'b1);
    run_paced(4);

    // hop 4 of both streams runs every layer
    pcm_pace = 1'b1;
    start_stream(8, 24);
    wait_hops(1, 400_000);
    while (!u_dut.sched_busy) @(posedge clk);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    if (!u_dut.sched_busy) fail("the hop ended before the reset");
    pcm_on = 1'b0;
    pcm_pace = 1'b0;
    reset_block(2);
    model_streams = '{1'b0, 1'b0};
    event_floor = '{0, 0};

    gap = apb_gap_max;
    apb_gap_max = 0;
    load(0, 0, 0);
    apb_gap_max = gap;
    load(1, 1, 0);
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_EVENT_MASK | TV_IRQ_ERROR_MASK);
    configure_front_end();
    stream_thresholds(0, 0, 0, 0);
    stream_thresholds(1, 0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    bind_at_next_frame(1, 1, 1, 1'b1);
    run_paced(model_warmup[1] + 2);
    expect_stream_events(small_classes + s2r3_classes, "streams after reset");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error after reset");
  endtask

  // An overrun on a chosen frame, the one after the next hop of model 0 that runs every layer
  // of a network with SX2 in layer 0. That frame ends while the hop runs, so the hop numbers of
  // the overrun and of the restart are the same in every run of the test.
  task automatic overrun_after_layer_hop(inout int events);
    logic [31:0] hop;
    int overruns;
    apb_read(12'(TV_REG_HOP), hop);
    if ((int'(hop) + 1 - stream_start[0]) % 2 != 0) begin
      run_stream_hops(1, events);
      apb_read(12'(TV_REG_HOP), hop);
    end
    overruns = overruns_seen;
    overrun_frame = pcm_sent / 256 + 1;
    run_stream_hops(2, events);
    overrun_frame = -1;
    if (overruns_seen != overruns + 1 || stream_start[0] != int'(hop) + 3)
      fail($sformatf("forced overrun: %0d overruns and a stream start at hop %0d, want one at %0d",
                     overruns_seen - overruns, stream_start[0], hop + 3));
    expect_error_then_clear(TV_ERR_OVERRUN, "OVERRUN", "forced overrun");
  endtask

  // Two streams of one model, restarted between them, with thresholds chosen from the C model's
  // scores of an earlier run, so that classes turn on, off and on again. +model0=NAME, +chan=N,
  // +smooth=N hops of smoothing, +hops=N decisions per stream, +restart=bind or overrun,
  // +thresholds=FILE with lines of class, ON, OFF and REFRACTORY, +scores=FILE for the C model's
  // smoothed scores, +min_events=N. +calibrate keeps the reset thresholds and counts nothing.
  task automatic test_stream_events();
    string name, restart, path;
    int chan, smooth, hops, classes, min_events, file, cls, on_level, off_level, refractory;
    int on[16], off[16], refr[16], counts[2][16];
    int events, second_start, first_events, refires, cycling, again, runs_before, hops_before;
    bit calibrate;
    chan = 0;
    smooth = 1;
    hops = 40;
    restart = "bind";
    min_events = 20;
    if (!$value$plusargs("model0=%s", name)) begin
      fail("stream events test without +model0");
      return;
    end
    void'($value$plusargs("chan=%d", chan));
    void'($value$plusargs("smooth=%d", smooth));
    void'($value$plusargs("hops=%d", hops));
    void'($value$plusargs("restart=%s", restart));
    void'($value$plusargs("min_events=%d", min_events));
    calibrate = $test$plusargs("calibrate");
    if (restart != "bind" && restart != "overrun") fail({"unknown restart ", restart});
    if (smooth < 1 || smooth > 16) fail($sformatf("smoothing of %0d hops", smooth));
    if (load_image(0, name) <= 0) return;
    if (tvm_dpi_image_status(0) != 0 || !image_streams(0))
      fail($sformatf("%s is not a good streaming image", name));
    classes = image_classes(0);

    for (int c = 0; c < 16; c++) begin
      on[c] = 255;
      off[c] = 0;
      refr[c] = 0;
      counts[0][c] = 0;
      counts[1][c] = 0;
    end
    if (!calibrate) begin
      if (!$value$plusargs("thresholds=%s", path)) begin
        fail("stream events test without +thresholds or +calibrate");
        return;
      end
      file = $fopen(path, "r");
      if (file == 0) begin
        fail({"cannot read ", path});
        return;
      end
      while ($fscanf(file, "%d %d %d %d", cls, on_level, off_level, refractory) == 4) begin
        if (cls < 0 || cls >= classes) fail($sformatf("%s: class %0d", path, cls));
        else begin
          on[cls] = on_level;
          off[cls] = off_level;
          refr[cls] = refractory;
        end
      end
      $fclose(file);
    end
    if ($value$plusargs("scores=%s", path)) tvm_dpi_scores_open(path);
    pcm_steady = 1'b1;
    stretch_hops = 4;
    watchdog_limit = 2_000_000 + 150_000 * longint'(2 * (image_warmup(0) + hops) + 4);

    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    apb_write(12'(TV_REG_DET_CFG), 32'(smooth - 1));
    tvm_dpi_det_cfg(smooth - 1);
    configure_front_end();
    load(0, 0, 0);
    for (int c = 0; c < classes; c++) thresh(0, c, on[c], off[c], refr[c]);
    bind_at_next_frame(0, 0, chan, 1'b1);
    events = 0;
    runs_before = tvm_dpi_runs_checked();
    hops_before = hops_started;
    popped_hop.delete();
    popped_info.delete();
    run_stream_hops(model_warmup[0] + hops, events);

    if (restart == "overrun") overrun_after_layer_hop(events);
    else bind_at_next_frame(0, 0, chan, 1'b1);
    second_start = stream_start[0];
    run_stream_hops(model_warmup[0] + hops, events);

    // A class with two events in one stream turned off between them
    first_events = 0;
    for (int k = 0; k < popped_info.size(); k++) begin
      int second;
      second = popped_hop[k] >= second_start;
      first_events += !second;
      counts[second][(popped_info[k] >> 8) & 15]++;
    end
    refires = 0;
    cycling = 0;
    again = 0;
    for (int c = 0; c < classes; c++) begin
      for (int k = 0; k < 2; k++) refires += counts[k][c] > 1 ? counts[k][c] - 1 : 0;
      cycling += counts[0][c] > 1 || counts[1][c] > 1;
      again += counts[0][c] > 0 && counts[1][c] > 0;
    end

    if (tvm_dpi_runs_checked() - runs_before != hops_started - hops_before)
      fail($sformatf("%0d model runs checked in %0d hops", tvm_dpi_runs_checked() - runs_before,
                     hops_started - hops_before));
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error");
    if (events != popped_info.size())
      fail($sformatf("%0d events popped, %0d recorded", events, popped_info.size()));
    if (!calibrate) begin
      if (drops_seen > 0) fail($sformatf("%0d events dropped, which the counts miss", drops_seen));
      if (events < min_events) fail($sformatf("%0d events, want at least %0d", events, min_events));
      if (cycling == 0) fail("no class turned off and on again within a stream");
      if (again == 0) fail("no class turned on again after the restart");
      if (tvm_dpi_refractory_holds() == 0) fail("no class was held off by its refractory count");
    end
    $display("smoothing %0d hops, %s restart at hop %0d, hops %0d", smooth, restart, second_start,
             hops_started - hops_before);
    $display("events %0d (%0d before the restart, %0d after)", events, first_events,
             events - first_events);
    $display("off transitions %0d in the C model, %0d seen as an event again in %0d classes",
             tvm_dpi_off_transitions(), refires, cycling);
    $display("classes on again after the restart %0d, refractory holds %0d", again,
             tvm_dpi_refractory_holds());
  endtask

  // GRU restarts

  // Waits, inside a paced hop, until the GRU layer has retired terms and then `delay` cycles more
  task automatic wait_inside_gru(input int delay, input string what);
    longint start;
    start = cycle;
    while (!(gru_layer && gru_retires > 0) && cycle - start < 1_000_000) @(posedge clk);
    repeat (delay) @(posedge clk);
    if (!gru_layer) fail({what, ": the GRU layer ended before it"});
  endtask

  // A bind, an overrun and a reset of +model0, each inside a GRU layer of an even hop, each
  // followed by a new stream from h = 0. Every class is on at once, so each stream gives one
  // event per class, exactly at the end of its warm-up.
  task automatic test_gru_restart();
    string name;
    int classes, overruns_before;
    logic [31:0] hop;
    if (!$value$plusargs("model0=%s", name)) begin
      fail("GRU restart test without +model0");
      return;
    end
    if (load_image(0, name) <= 0) return;
    if (!image_streams(0) || tvm_dpi_image_status(0) != 0)
      fail($sformatf("%s is not a legal streaming image", name));
    classes = image_classes(0);
    watchdog_limit = 6_000_000;
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    load(0, 0, 0);
    stream_thresholds(0, 0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    run_paced(model_warmup[0] + 3);
    expect_stream_events(classes, "first stream");
    check_first_decision(0, "first stream");

    // bind pushed inside the GRU layer, due at the next frame
    apb_read(12'(TV_REG_HOP), hop);
    if ((int'(hop) + 1 - stream_start[0]) % 2 != 0) run_paced(1);
    fork
      run_paced(1);
      begin
        wait_inside_gru(100, "bind");
        bind_model(0, 0, 0, 0);
        if (!gru_layer) fail("the bind completed after the GRU layer");
        stream_start[0] = hop_number + 1;
        event_floor[0] = stream_start[0] + model_warmup[0];
        first_event_hop[0] = -1;
        $display("bind inside the GRU layer of hop %0d, %0d GRU terms retired", hop_number,
                 gru_retires);
      end
    join
    run_paced(model_warmup[0] + 3);
    expect_stream_events(classes, "after the bind");
    check_first_decision(0, "after the bind");

    // The overrun frame's samples come as fast as the block takes them, and its last one is
    // held until the GRU layer of the hop before it has run 300 cycles, measured from the last
    // sample of the frame that started that hop. The front end's latency then cancels out.
    apb_read(12'(TV_REG_HOP), hop);
    if ((int'(hop) + 1 - stream_start[0]) % 2 != 0) run_paced(1);
    if (gru_start_offset < 0) fail("no GRU layer was seen before the overrun");
    $display("GRU layer %0d cycles into its hop", gru_start_offset);
    overruns_before = overruns_seen;
    overrun_frame = pcm_sent / 256 + 1;
    overrun_delay = gru_start_offset + 300;
    pace_min = 1;
    pace_max = 3;
    run_paced(2);
    pace_min = 8;
    pace_max = 24;
    overrun_frame = -1;
    overrun_delay = 0;
    if (overruns_seen != overruns_before + 1)
      fail($sformatf("%0d overruns, want one", overruns_seen - overruns_before));
    else if (!overrun_in_gru)
      fail($sformatf("the overrun frame landed %0d cycles into its hop, outside the GRU from %0d",
                     overrun_offset, gru_start_offset));
    else
      $display("overrun %0d cycles into the hop, inside the GRU from %0d, new stream at hop %0d",
               overrun_offset, gru_start_offset, stream_start[0]);
    expect_error_then_clear(TV_ERR_OVERRUN, "OVERRUN", "overrun in the GRU layer");
    run_paced(model_warmup[0] + 3);
    expect_stream_events(classes, "after the overrun");
    check_first_decision(0, "after the overrun");

    // reset inside the GRU layer, then the image again from the first cycle after reset
    apb_read(12'(TV_REG_HOP), hop);
    if ((int'(hop) + 1 - stream_start[0]) % 2 != 0) run_paced(1);
    pcm_pace = 1'b1;
    pcm_stall_pct = 0;
    start_stream(pace_min, pace_max);
    wait_hops(1, 400_000);
    wait_inside_gru(200, "reset");
    $display("reset inside the GRU layer of hop %0d, %0d GRU terms retired", hop_number,
             gru_retires);
    pcm_on = 1'b0;
    pcm_pace = 1'b0;
    reset_block(2);
    model_streams = '{1'b0, 1'b0};
    event_floor = '{0, 0};
    load(0, 0, 0);
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    stream_thresholds(0, 0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    run_paced(model_warmup[0] + 3);
    expect_stream_events(classes, "after the reset");
    check_first_decision(0, "after the reset");
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error at the end");
  endtask

  // Zero-skipping

  // One paced hop with CTRL.ZERO_SKIP written `delay` cycles after it started
  task automatic run_hop_writing_skip(input bit on, input longint delay);
    fork
      run_paced(1);
      begin
        while (!hop_running) @(posedge clk);
        repeat (delay) @(posedge clk);
        if (!hop_running) fail("the hop ended before the CTRL write");
        write_zero_skip(on);
        if (!hop_running) fail("the hop ended during the CTRL write");
      end
    join
  endtask

  // CTRL.ZERO_SKIP written between hops and halfway through hops of +model0=NAME, which must
  // drop weights whenever skipping is on. A hop runs with the setting at its start.
  task automatic test_zero_toggle();
    string name;
    bit start_skip[7] = '{1, 0, 0, 1, 1, 0, 1};
    int middle[7] = '{-1, -1, 1, -1, 0, -1, -1};
    longint dropped[7];
    if (!$value$plusargs("model0=%s", name)) begin
      fail("zero toggle test without +model0");
      return;
    end
    if (load_image(0, name) <= 0) return;
    if (tvm_dpi_image_status(0) != 0) fail($sformatf("%s: the C model gives status %0d", name,
                                                     tvm_dpi_image_status(0)));
    apb_write(12'(TV_REG_IRQ_ENABLE), TV_IRQ_ERROR_MASK);
    configure_front_end();
    load(0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);

    for (int h = 0; h < 7; h++) begin
      string what;
      what = $sformatf("toggle hop %0d", h);
      if (start_skip[h] != ((ctrl_value & TV_CTRL_ZERO_SKIP_MASK) != 0))
        write_zero_skip(start_skip[h]);
      if (middle[h] < 0) run_paced(1);
      else run_hop_writing_skip(1'(middle[h]), last_hop_cycles / 2);
      dropped[h] = want_dropped;
      if (hop_zero_skip != start_skip[h])
        fail($sformatf("%s ran with skip %0d, want %0d", what, hop_zero_skip, start_skip[h]));
      if (start_skip[h] && want_dropped == 0)
        fail($sformatf("%s: no weight dropped with skipping on, so the test shows nothing", what));
      if (!start_skip[h] && want_dropped != 0)
        fail($sformatf("%s: the model drops %0d weights with skipping off", what, want_dropped));
      expect_reg(12'(TV_REG_CTRL), 32'h7, ctrl_value, {what, ": CTRL read back"});
      $display("%s: skip %0d at the start%s, %0d weights dropped", what, start_skip[h],
               middle[h] < 0 ? "" : $sformatf(", %0d written halfway", middle[h]), dropped[h]);
    end
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error");
    if (tvm_dpi_runs_checked() != 7) fail($sformatf("%0d model runs checked, want 7",
                                                    tvm_dpi_runs_checked()));
  endtask

  // Reset inside a layer of a hop of +model0 with skipping off, after a hop with skipping on.
  // CTRL must come back with ZERO_SKIP set and PERF_DROPPED at 0, and +model1 (the same image
  // when absent) then runs with skipping on, so a zero flag or a setting left from before the
  // reset would show as a drop the model does not make.
  task automatic test_zero_reset();
    string names[2];
    int runs_before;
    if (!$value$plusargs("model0=%s", names[0])) begin
      fail("zero reset test without +model0");
      return;
    end
    if (!$value$plusargs("model1=%s", names[1])) names[1] = names[0];
    for (int m = 0; m < 2; m++) if (load_image(m, names[m]) <= 0) return;
    configure_front_end();
    load(0, 0, 0);
    bind_at_next_frame(0, 0, 0, 1'b1);
    run_paced(1);
    if (want_dropped == 0) fail("the first hop dropped no weight, so no zero flag was used");

    // the second hop runs without skipping and is cut short
    write_zero_skip(1'b0);
    pcm_pace = 1'b1;
    start_stream(8, 24);
    wait_hops(1, 400_000);
    while (!u_dut.sched_busy) @(posedge clk);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    if (!u_dut.sched_busy) fail("the hop ended before the reset");
    pcm_on = 1'b0;
    pcm_pace = 1'b0;
    reset_block(2);
    zero_skip = 1'b1;
    expect_reg(12'(TV_REG_CTRL), 32'hFFFF_FFFF, TV_CTRL_ZERO_SKIP_MASK, "CTRL after reset");
    expect_reg(12'(TV_REG_PERF_DROPPED), 32'hFFFF_FFFF, 0, "PERF_DROPPED after reset");

    runs_before = tvm_dpi_runs_checked();
    load(0, 1, 0);
    configure_front_end();
    bind_at_next_frame(0, 0, 0, 1'b1);
    run_paced(2);
    if (tvm_dpi_runs_checked() - runs_before != 2)
      fail($sformatf("%0d model runs checked after the reset, want 2",
                     tvm_dpi_runs_checked() - runs_before));
    expect_reg(12'(TV_REG_ERR_STATUS), 32'hFFFF_FFFF, 0, "no error after the reset");
    $display("%s before the reset, %s after it, %0d weights dropped in the last hop", names[0],
             names[1], want_dropped);
  endtask

  initial begin
    string dump_path;
    int seed;
    if ($value$plusargs("test=%s", test_name)) ;
    if ($value$plusargs("images=%s", image_dir)) ;
    if ($value$plusargs("watchdog=%d", watchdog_limit)) ;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      pcm_noise_seed = seed;
    end
    if ($value$plusargs("dump=%s", dump_path)) tvm_dpi_dump_open(dump_path);
    if ($value$plusargs("trace=%s", dump_path)) begin
      trace = $fopen(dump_path, "w");
      if (trace == 0) fail({"cannot write ", dump_path});
    end
    if ($value$plusargs("cycles=%s", dump_path)) begin
      cycle_trace = $fopen(dump_path, "w");
      if (cycle_trace == 0) fail({"cannot write ", dump_path});
    end
    if ($value$plusargs("pace_min=%d", pace_min)) ;
    if ($value$plusargs("run_gap_min=%d", run_gap_min)) ;
    if ($value$plusargs("run_gap_max=%d", run_gap_max)) ;
    if ($value$plusargs("pace_max=%d", pace_max)) ;
    begin
      int on;
      if ($value$plusargs("zero_skip=%d", on)) zero_skip = on != 0;
    end
    if ($value$plusargs("pcm=%s", pcm_mode) && pcm_mode != "silence" && pcm_mode != "tone" &&
        pcm_mode != "bands" && pcm_mode != "noise")
      fail({"unknown PCM source ", pcm_mode});
    if ($value$plusargs("mel_offset=%d", mel_offset)) ;
    if ($value$plusargs("busy=%d", busy_enforce)) ;
    pcm_steady = $test$plusargs("steady");
    if ($test$plusargs("slow_bus")) begin
      u_mem.ar_ready_pct = 20;
      u_mem.r_valid_pct = 25;
      apb_gap_max = 8;
    end
    if ($value$plusargs("apb_gap_max=%d", apb_gap_max)) ;
    apb_trace = $test$plusargs("apb_trace");
    // features against the front-end model only where asked, so engine tests stand alone
    tvm_dpi_fe_check($test$plusargs("fe_check") && tvm_dpi_fe_present());
    if ($test$plusargs("fe_check") && !tvm_dpi_fe_present()) fail("front-end model not built");
    $display("test %s, front-end model %s", test_name, tvm_dpi_fe_present() ? "built" : "absent");

    // a real edge on rst_n, so the asynchronous resets act before the first clock
    ctrl_value = TV_CTRL_ZERO_SKIP_MASK;
    #1 rst_n = 1'b0;
    tvm_dpi_reset();
    tvm_dpi_fe_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "minimal": test_minimal();
      "stream": test_stream();
      "overrun": test_overrun();
      "corner": test_corner();
      "mixed": test_mixed();
      "registers": test_registers();
      "load_errors": test_load_errors();
      "binds": test_binds();
      "tail_layout": test_tail_layout();
      "reset_apb": test_reset("apb");
      "reset_axi": test_reset("axi");
      "reset_pcm": test_reset("pcm");
      "reset_engine": test_reset("engine");
      "reset_layer": test_reset("layer");
      "perf": test_perf(1, 1);
      "two_models": test_perf(1, 2);
      "net": test_net();
      "event_overflow": test_event_overflow(1'b0);
      "event_pop_full": test_event_overflow(1'b1);
      "model_bad": test_model_bad();
      "stream_bad": test_stream_bad();
      "apb_back_to_back": test_apb_back_to_back();
      "stream_run": test_stream_run();
      "stream_refused": test_stream_refused();
      "stream_restart": test_stream_restart();
      "stream_binds": test_stream_binds();
      "stream_bad_header": test_stream_bad_header();
      "stream_reset": test_stream_reset();
      "stream_events": test_stream_events();
      "zero_toggle": test_zero_toggle();
      "zero_reset": test_zero_reset();
      "gru_restart": test_gru_restart();
      default: fail({"unknown test ", test_name});
    endcase

    begin
      longint start;
      start = cycle;
      while (perf_due && rst_n && cycle - start < 1000) @(posedge clk);
      if (perf_due && rst_n) fail("the registers of the last hop were never read");
    end
    if (hops_ended > 0 && perf_checks == 0) fail("no hop had its performance registers read");
    $display("performance registers read after %0d of %0d hops", perf_checks, hops_ended);

    tvm_dpi_dump_close();
    tvm_dpi_scores_close();
    if (trace) $fclose(trace);
    if (cycle_trace) $fclose(cycle_trace);
    if (thresh_expected.size() != 0)
      fail($sformatf("%0d threshold writes never reached tv_det", thresh_expected.size()));
    tvm_dpi_cover_report();
    $display("cover: %0d AXI bursts, %0d outstanding at most, %0d SLVERR beats, %0d overruns",
             u_mem.bursts, u_mem.peak_outstanding, u_mem.slverr_beats, overruns_seen);
    if (u_mem.errors) fail($sformatf("%0d AXI protocol errors", u_mem.errors));
    if (drops_seen != tvm_dpi_event_overflows())
      fail($sformatf("%0d events dropped, want %0d", drops_seen, tvm_dpi_event_overflows()));
    $display("cover: %0d APB transfers, %0d back to back", apb_transfers, apb_back_to_back);
    if (model_errors_seen > 0 && test_name != "model_bad" && test_name != "stream_restart" &&
        test_name != "stream_bad_header")
      fail($sformatf("%0d MODEL_BAD pulses with only good images bound", model_errors_seen));
    if (model_errors_seen != tvm_dpi_aborted_runs())
      fail($sformatf("%0d MODEL_BAD pulses, want %0d", model_errors_seen, tvm_dpi_aborted_runs()));
    if (stream_errors_seen != tvm_dpi_stream_runs())
      fail($sformatf("%0d STREAM_BAD pulses, want %0d", stream_errors_seen, tvm_dpi_stream_runs()));
    $display("model errors %0d (feature %0d), testbench errors %0d", tvm_dpi_errors(),
             tvm_dpi_feature_errors(), errors);
    if (errors == 0 && tvm_dpi_errors() == 0) $display("PASS tb_top %s", test_name);
    else $display("FAIL tb_top %s", test_name);
    $finish;
  end

endmodule
