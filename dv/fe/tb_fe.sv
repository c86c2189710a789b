// Front-end testbench: PCM and APB in, feature bytes checked against tvm_fe

module tb_fe;

  `include "tv_defs.vh"

  import "DPI-C" function int fe_dpi_open(input string path);
  import "DPI-C" function int fe_dpi_param(
    input string key,
    input int fallback
  );
  import "DPI-C" function int unsigned fe_dpi_pcm(input int index);
  import "DPI-C" function int fe_dpi_table_length();
  import "DPI-C" function int unsigned fe_dpi_table(input int index);
  import "DPI-C" function int fe_dpi_random(input int range);
  import "DPI-C" function int fe_dpi_header_offset(input string name);
  import "DPI-C" function void fe_dpi_reset();
  import "DPI-C" function void fe_dpi_reg_write(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int unsigned fe_dpi_reg_read(input int unsigned addr);
  import "DPI-C" function void fe_dpi_sample(input int unsigned tdata);
  import "DPI-C" function void fe_dpi_window(
    input int first,
    input int re,
    input int im,
    input int exponent0,
    input int exponent1
  );
  import "DPI-C" function void fe_dpi_bin(
    input int k,
    input int re0,
    input int im0,
    input int re1,
    input int im1,
    input int exponent0,
    input int exponent1
  );
  import "DPI-C" function int fe_dpi_pending();
  import "DPI-C" function int unsigned fe_dpi_frames();
  import "DPI-C" function int fe_dpi_finish(input string dump_path);

  localparam int PACE_RANDOM = 0;
  localparam int PACE_BACK_TO_BACK = 1;
  localparam int PACE_MIN_SPACING = 2;

  localparam int RESET_NOW = 0;
  localparam int RESET_WINDOW = 1;
  localparam int RESET_BINS = 2;
  localparam int RESET_FEATURES = 3;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;

  logic [11:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;

  wire         arvalid;
  wire  [ 3:0] arid;
  wire  [31:0] araddr;
  wire  [ 7:0] arlen;
  wire  [ 2:0] arsize;
  wire  [ 1:0] arburst;
  wire         arlock;
  wire  [ 3:0] arcache;
  wire  [ 2:0] arprot;
  wire         rready;

  logic        tvalid = 1'b0;
  wire         tready;
  logic [31:0] tdata = '0;
  wire         irq;

  always #1.302 clk = ~clk;

  tv_top dut (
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
      .arready(1'b0),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (1'b0),
      .rready (rready),
      .rid    (4'd0),
      .rdata  (64'd0),
      .rresp  (2'd0),
      .rlast  (1'b0),
      .tvalid (tvalid),
      .tready (tready),
      .tdata  (tdata),
      .irq    (irq)
  );

  bind tv_mel fe_feat_monitor u_fe_feat_monitor (
      .clk              (clk),
      .rst_n            (rst_n),
      .mel_feat_wr_valid(mel_feat_wr_valid),
      .mel_feat_wr_chan (mel_feat_wr_chan),
      .mel_feat_wr_band (mel_feat_wr_band),
      .mel_feat_wr_hop  (mel_feat_wr_hop),
      .mel_feat_wr_value(mel_feat_wr_value)
  );

  int          errors = 0;
  int          cycle = 0;
  bit          run_set = 1'b0;
  bit          check_tready = 1'b0;
  int          accepted = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Accepted beats feed the model
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      fe_dpi_sample(tdata);
      accepted <= accepted + 1;
    end
  end

  // Window samples and split bins, to tell which unit a feature mismatch comes from
  int window_frames = 0;
  int window_position = 0;
  int bin_frames = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_frames   <= 0;
      window_position <= 0;
      bin_frames      <= 0;
    end else begin
      if (dut.pcm_frame_valid) begin
        window_position <= dut.pcm_frame_first ? 1 : window_position + 1;
        if (dut.pcm_frame_last) window_frames <= window_frames + 1;
      end
      if (dut.fft_bin_valid && dut.mel_bin_ready && dut.fft_bin_last) bin_frames <= bin_frames + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.pcm_frame_valid)
      fe_dpi_window(
          int'(dut.pcm_frame_first),
          int'($signed(dut.pcm_frame_re)),
          int'($signed(dut.pcm_frame_im)),
          int'(dut.pcm_frame_exp0),
          int'(dut.pcm_frame_exp1)
      );
    if (rst_n && dut.fft_bin_valid && dut.mel_bin_ready)
      fe_dpi_bin(
          int'(dut.fft_bin_index),
          int'($signed(dut.fft_bin_re0)),
          int'($signed(dut.fft_bin_im0)),
          int'($signed(dut.fft_bin_re1)),
          int'($signed(dut.fft_bin_im1)),
          int'(dut.fft_bin_exp0),
          int'(dut.fft_bin_exp1)
      );
  end

  // tready rules
  always @(posedge clk) begin
    if (tready && (!rst_n || !run_set)) begin
      $display("ERROR cycle %0d: tready high while %s", cycle, rst_n ? "RUN is 0" : "in reset");
      errors++;
    end
    if (check_tready && rst_n && run_set && !tready) begin
      $display("ERROR cycle %0d: tready low in a stream at the minimum spacing", cycle);
      errors++;
    end
  end

  // Outputs held low in reset
  always @(posedge clk) begin
    if (!rst_n && (pready || arvalid || rready || irq)) begin
      $display("ERROR cycle %0d: an output is high in reset", cycle);
      errors++;
    end
  end

  // APB driver

  // APB signals change on the falling edge and are sampled on the rising
  // edge. An access that directly follows another one (same time, no idle
  // cycle) keeps psel high and goes straight from ACCESS to SETUP.
  realtime apb_end_time = -1.0;

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic slverr);
    int wait_cycles = 0;

    if ($realtime != apb_end_time) @(negedge clk);
    repeat (fe_dpi_random(3)) begin
      psel    = 1'b0;
      penable = 1'b0;
      @(negedge clk);
    end

    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 64) $fatal(1, "APB access to 0x%03h never completed", addr);
    end while (!pready);
    rdata = prdata;
    slverr = pslverr;

    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    apb_end_time = $realtime;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr) begin
      $display("ERROR: APB write 0x%08h to 0x%03h answered PSLVERR", data, addr);
      errors++;
    end else begin
      fe_dpi_reg_write(32'(addr), data);
      if (addr == TV_REG_CTRL) run_set <= data[TV_CTRL_RUN];
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, 32'd0, data, slverr);
    if (slverr) begin
      $display("ERROR: APB read of 0x%03h answered PSLVERR", addr);
      errors++;
    end
  endtask

  // Read a front-end register and compare it with the model's copy
  int read_errors = 0;

  task automatic apb_check(input logic [11:0] addr);
    logic [31:0] value;
    logic [31:0] expected;
    apb_read(addr, value);
    expected = fe_dpi_reg_read(32'(addr));
    if (value != expected) begin
      if (read_errors++ < 5)
        $display("ERROR: register 0x%03h reads 0x%08h, model 0x%08h", addr, value, expected);
      errors++;
    end
  endtask

  task automatic apb_expect_error(input logic write, input logic [11:0] addr,
                                  input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    apb_access(write, addr, data, rdata, slverr);
    if (!slverr) begin
      $display("ERROR: %s of 0x%03h while RUN is 1 completed without PSLVERR",
               write ? "write" : "read", addr);
      errors++;
    end
  endtask

  // Table accesses with RUN high fail and change nothing
  task automatic check_table_locked();
    apb_write(TV_REG_MEL_TAB_ADDR, 32'd0);
    apb_expect_error(1'b1, TV_REG_MEL_TAB_DATA, ~fe_dpi_table(0));
    apb_expect_error(1'b0, TV_REG_MEL_TAB_DATA, 32'd0);
    apb_check(TV_REG_MEL_TAB_ADDR);
    apb_write(TV_REG_CTRL, 32'd0);
    apb_check(TV_REG_MEL_TAB_DATA);
  endtask

  // Register offsets against the firmware header

  task automatic check_offsets();
    if (fe_dpi_header_offset("CTRL") != int'(TV_REG_CTRL) ||
        fe_dpi_header_offset("PREEMPH") != int'(TV_REG_PREEMPH) ||
        fe_dpi_header_offset("HOP") != int'(TV_REG_HOP) ||
        fe_dpi_header_offset("MEL_FLOOR") != int'(TV_REG_MEL_FLOOR) ||
        fe_dpi_header_offset("MEL_CTRL") != int'(TV_REG_MEL_CTRL) ||
        fe_dpi_header_offset("MEL_SCALE") != int'(TV_REG_MEL_SCALE) ||
        fe_dpi_header_offset("MEL_TAB_ADDR") != int'(TV_REG_MEL_TAB_ADDR) ||
        fe_dpi_header_offset("MEL_TAB_DATA") != int'(TV_REG_MEL_TAB_DATA)) begin
      $display("ERROR: register offsets differ between tv_defs.vh and tv_regs.h");
      errors++;
    end
  endtask

  // Front-end setup with RUN low

  task automatic program_table();
    int length = fe_dpi_table_length();
    apb_write(TV_REG_MEL_TAB_ADDR, 32'd0);
    for (int i = 0; i < length; i++) apb_write(TV_REG_MEL_TAB_DATA, fe_dpi_table(i));

    apb_write(TV_REG_MEL_TAB_ADDR, 32'd0);
    for (int i = 0; i < length; i++) apb_check(TV_REG_MEL_TAB_DATA);
    apb_check(TV_REG_MEL_TAB_ADDR);
  endtask

  task automatic configure(input bit with_table);
    logic [31:0] id;
    apb_read(TV_REG_ID, id);
    if (id != TV_ID_VALUE) begin
      $display("ERROR: ID reads 0x%08h", id);
      errors++;
    end
    apb_write(TV_REG_PREEMPH, 32'(fe_dpi_param("preemph_coef", 0)));
    apb_write(TV_REG_MEL_FLOOR, 32'(fe_dpi_param("mel_floor", 0)));
    apb_write(TV_REG_MEL_CTRL, 32'(fe_dpi_param("mel_ctrl", 0)));
    apb_write(TV_REG_MEL_SCALE, 32'(fe_dpi_param("mel_scale", 0)));
    apb_check(TV_REG_MEL_FLOOR);
    apb_check(TV_REG_MEL_CTRL);
    apb_check(TV_REG_MEL_SCALE);
    if (with_table) program_table();
    apb_write(TV_REG_CTRL, (32'(fe_dpi_param("preemph_en", 0)) << TV_CTRL_PREEMPH_EN) |
                               (32'd1 << TV_CTRL_RUN));
  endtask

  // Reset, asserted and released between clock edges

  task automatic pulse_reset(input int cycles);
    #0.5;
    rst_n   = 1'b0;
    run_set <= 1'b0;
    fe_dpi_reset();
    psel    = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
  endtask

  // PCM driver

  // A beat counts as sent at the edge where tvalid and tready are both high,
  // so a reset in mid-stream neither loses nor repeats a sample.
  int index = 0;

  task automatic offer(input bit present);
    if (present && index < fe_dpi_param("samples", 0)) begin
      tvalid <= 1'b1;
      tdata  <= fe_dpi_pcm(index);
    end else begin
      tvalid <= 1'b0;
    end
  endtask

  task automatic stream(input int last, input int pacing, input int gap_percent,
                        input int spacing, input int stall_cycles, input bit keep_offering);
    int quiet = 0;
    offer(tvalid || pacing == PACE_BACK_TO_BACK);
    while (index < last) begin
      @(posedge clk);
      if (tvalid && tready) begin
        index++;
        if (pacing == PACE_MIN_SPACING) quiet = spacing - 1;
        else if (pacing == PACE_RANDOM && stall_cycles > 0 && index % TV_HOP_SAMPLES == 100)
          quiet = stall_cycles;
        else if (pacing == PACE_RANDOM && fe_dpi_random(100) < gap_percent)
          quiet = 1 + fe_dpi_random(4);
        else quiet = 0;
      end else if (!tvalid && quiet > 0) begin
        quiet--;
      end
      if (index >= last) offer(keep_offering);
      else if (tvalid && !tready) offer(1'b1);
      else offer(quiet == 0);
    end
  endtask

  // Reset points inside the newest frame, counted from the samples sent
  task automatic wait_for_reset_point(input int reset_event, input int position);
    int newest = index / TV_HOP_SAMPLES;
    case (reset_event)
      RESET_WINDOW: begin
        do @(posedge clk);
        while (!(dut.pcm_frame_valid && window_frames == newest - 1 && window_position == position));
      end
      RESET_BINS: begin
        do @(posedge clk);
        while (!(dut.fft_bin_valid && dut.mel_bin_ready && bin_frames == newest - 1 &&
                 int'(dut.fft_bin_index) == position));
      end
      RESET_FEATURES: begin
        do @(posedge clk);
        while (!(dut.u_mel.mel_feat_wr_valid && int'(dut.u_mel.mel_feat_wr_hop) == newest &&
                 int'(dut.u_mel.mel_feat_wr_band) == position));
      end
      default: ;
    endcase
  endtask

  task automatic drain(input int timeout);
    int waited = 0;

    // Let the sample monitor see the last beat first
    repeat (2) @(posedge clk);
    while (fe_dpi_pending() > 0 && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (fe_dpi_pending() > 0) begin
      $display("ERROR: %0d feature bytes still missing %0d cycles after the last beat",
               fe_dpi_pending(), timeout);
      errors++;
    end
  endtask

  // Test sequence

  string case_path;
  string dump_path;

  initial begin
    int samples;
    int pacing;
    int gap_percent;
    int spacing;
    int stall_cycles;
    int reset_sample;
    int reset_delay;
    int reset_event;
    int pause_sample;
    int drain_cycles;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "+case=PATH is required");
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "";
    if (fe_dpi_open(case_path) != 0) $fatal(1, "cannot read case %s", case_path);

    samples      = fe_dpi_param("samples", 0);
    pacing       = fe_dpi_param("pacing", PACE_RANDOM);
    gap_percent  = fe_dpi_param("gap_percent", 30);
    spacing      = fe_dpi_param("spacing", 1);
    stall_cycles = fe_dpi_param("stall_cycles", 0);
    reset_sample = fe_dpi_param("reset_sample", -1);
    reset_delay  = fe_dpi_param("reset_delay", 0);
    reset_event  = fe_dpi_param("reset_event", RESET_NOW);
    pause_sample = fe_dpi_param("pause_sample", -1);
    drain_cycles = fe_dpi_param("drain_cycles", 20000);
    check_offsets();

    fe_dpi_reset();
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    configure(1'b1);
    check_tready <= pacing == PACE_MIN_SPACING;

    if (reset_sample >= 0) begin
      // Mid-frame: the last beat of a hop went in and the frame is in flight.
      // Mid-stream: a beat is offered when the reset hits.
      stream(reset_sample, pacing, gap_percent, spacing, stall_cycles,
             reset_event == RESET_NOW);
      wait_for_reset_point(reset_event, reset_delay);
      check_tready <= 1'b0;
      pulse_reset(3);

      // Beat offered in the first cycle after reset; RUN is 0, so it must wait
      offer(1'b1);
      @(posedge clk);
      configure(fe_dpi_param("reload_table", 1) != 0);
      check_tready <= pacing == PACE_MIN_SPACING;
    end

    // RUN cleared and set again: the stream continues where it stopped, with
    // the pre-emphasis settings changed while it was stopped
    if (pause_sample >= 0) begin
      stream(pause_sample, pacing, gap_percent, spacing, stall_cycles, 1'b0);
      apb_write(TV_REG_CTRL, 32'(fe_dpi_param("preemph_en", 0)) << TV_CTRL_PREEMPH_EN);
      offer(1'b1);
      repeat (fe_dpi_param("pause_cycles", 1000)) @(posedge clk);
      apb_write(TV_REG_PREEMPH, 32'(fe_dpi_param("resume_preemph_coef", 0)));
      apb_write(TV_REG_CTRL, (32'(fe_dpi_param("resume_preemph_en", 0)) << TV_CTRL_PREEMPH_EN) |
                                 (32'd1 << TV_CTRL_RUN));
    end

    stream(samples, pacing, gap_percent, spacing, stall_cycles, 1'b0);
    check_tready <= 1'b0;
    drain(drain_cycles);

    apb_check(TV_REG_HOP);

    check_table_locked();

    errors += fe_dpi_finish(dump_path);
    if (accepted != samples) begin
      $display("ERROR: %0d beats accepted, %0d sent", accepted, samples);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", case_path, errors);
    $display("PASS %s: %0d samples, %0d frames", case_path, samples, fe_dpi_frames());
    $finish;
  end

  // Watchdog
  initial begin
    int limit;
    #1;
    limit = fe_dpi_param("max_cycles", 2000000);
    wait (cycle >= limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

endmodule
