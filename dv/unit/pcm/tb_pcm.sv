// tv_pcm unit testbench

`timescale 1ns / 1ps

module tb_pcm;

  `include "tv_defs.vh"

  localparam int MaxBeats = 4096;
  localparam int MaxWords = 16 * 513;
  localparam int HoldCycles = 460_000;
  localparam int MinSpacing = 1_800;
  localparam int ReadoutSpacing = 75;
  localparam int SingleHoldSpacing = 888;

  typedef enum int {
    PaceBackToBack,
    PaceRandom,
    PaceFixed
  } pace_e;

  typedef enum int {
    FftAlways,
    FftRandom,
    FftHold
  } fft_e;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tvalid = 1'b0;
  logic [31:0] tdata = '0;
  logic        reg_run = 1'b1;
  logic        reg_preemph_en = 1'b0;
  logic [15:0] reg_preemph_coef = '0;
  logic        fft_in_ready = 1'b0;
  wire         tready;
  wire         pcm_frame_valid;
  wire         pcm_frame_first;
  wire         pcm_frame_last;
  wire  [17:0] pcm_frame_re;
  wire  [17:0] pcm_frame_im;
  wire  [ 3:0] pcm_frame_exp0;
  wire  [ 3:0] pcm_frame_exp1;

  always #1 clk = ~clk;

  tv_pcm dut (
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

  // Case data
  logic   [31:0] beats                [MaxBeats];
  logic   [35:0] expected             [MaxWords];
  logic   [31:0] config_words         [       4];
  int            beat_count;
  int            frame_total;
  string         case_dir;

  // Scoreboard
  int            errors = 0;
  int            frames_seen = 0;
  int            sample_index = 0;
  bit            clear_counts = 1'b0;
  bit            check_frames = 1'b0;
  int            frame_offset = 0;
  bit            require_ready = 1'b0;
  int            spacing = MinSpacing;
  bit            hold_every = 1'b1;
  bit            toggle_run = 1'b0;
  int            stalled_beats = 0;
  int            quiet_exp_errors = 0;
  bit            check_quiet = 1'b0;
  longint        cycle = 0;
  longint        ready_time           [      16];
  int            accepted = 0;
  int            frames_started = 0;
  fft_e          fft_mode = FftAlways;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // Watchdog, about three times the whole run, so that a hang fails
  always @(posedge clk) begin
    if (cycle == 64'd10_000_000) begin
      error("watchdog expired");
      $display("FAIL tb_pcm (%0d errors)", errors);
      $finish;
    end
  end

  task automatic load_case(input string name);
    $readmemh({case_dir, "/", name, ".in"}, beats);
    $readmemh({case_dir, "/", name, ".exp"}, expected);
    $readmemh({case_dir, "/", name, ".cfg"}, config_words);
    beat_count = int'(config_words[0]);
    frame_total = int'(config_words[1]);
    reg_preemph_en = config_words[2][0];
    reg_preemph_coef = config_words[3][15:0];
    clear_counts = 1'b1;
    @(posedge clk);
    @(negedge clk);
    clear_counts = 1'b0;
  endtask

  // Frame checker
  always @(posedge clk) begin
    if (clear_counts) begin
      frames_seen  <= 0;
      sample_index <= 0;
    end else if (!rst_n) begin
      sample_index <= 0;
    end else if (check_frames && pcm_frame_valid) begin
      automatic int base = (frames_seen - frame_offset) * 513;
      automatic logic [35:0] want = expected[base+1+sample_index];
      if (pcm_frame_first != (sample_index == 0)) error("first flag misplaced");
      if (pcm_frame_last != (sample_index == 511)) error("last flag misplaced");
      if (sample_index == 0 && (pcm_frame_exp0 != expected[base][3:0] ||
                                pcm_frame_exp1 != expected[base][7:4]))
        error($sformatf(
              "frame %0d exponents %0d %0d, expected %0d %0d",
              frames_seen,
              pcm_frame_exp0,
              pcm_frame_exp1,
              expected[base][3:0],
              expected[base][7:4]
              ));
      if ({pcm_frame_im, pcm_frame_re} !== want)
        error($sformatf(
              "frame %0d sample %0d: %05x %05x, expected %05x %05x",
              frames_seen,
              sample_index,
              pcm_frame_re,
              pcm_frame_im,
              want[17:0],
              want[35:18]
              ));
      if (check_quiet && frames_seen >= 2 && sample_index == 0 && pcm_frame_exp0 != 4'd7)
        quiet_exp_errors++;
      if (sample_index == 511) begin
        sample_index <= 0;
        frames_seen  <= frames_seen + 1;
      end else begin
        sample_index <= sample_index + 1;
      end
    end
  end

  // Port rules
  always @(posedge clk) begin
    if (!rst_n && tready) error("tready high in reset");
    if (rst_n && !reg_run && tready) error("tready high while RUN is 0");
    if (rst_n && require_ready && !tready) error("tready fell at the minimum spacing");
    if (rst_n && tvalid && !tready) stalled_beats++;
    if (clear_counts || !rst_n) begin
      accepted <= 0;
    end else if (rst_n && tvalid && tready) begin
      accepted <= accepted + 1;
      if ((accepted + 1) % 256 == 0) ready_time[(accepted+1)/256-1] <= cycle;
    end
  end

  // tv_fft stand-in: once ready it stays ready until the frame's first sample
  always @(posedge clk) begin
    if (!rst_n) begin
      fft_in_ready   <= 1'b0;
      frames_started <= 0;
    end else begin
      if (pcm_frame_first) frames_started <= frames_started + 1;
      case (fft_mode)
        FftAlways: fft_in_ready <= 1'b1;
        FftRandom: begin
          if (pcm_frame_first) fft_in_ready <= 1'b0;
          else if (!fft_in_ready && $urandom_range(0, 399) == 0) fft_in_ready <= 1'b1;
        end
        default: begin
          automatic int next = frames_started + (pcm_frame_first ? 1 : 0);
          if (pcm_frame_first) fft_in_ready <= 1'b0;
          else if (next < frame_total && (accepted >= 256 * (next + 1)) &&
                   cycle >= ready_time[next] + ((hold_every || next == 0) ? HoldCycles : 0))
            fft_in_ready <= 1'b1;
        end
      endcase
    end
  end

  // RUN toggling
  always @(negedge clk) begin
    if (toggle_run && $urandom_range(0, 199) == 0) reg_run <= !reg_run;
    else if (!toggle_run) reg_run <= 1'b1;
  end

  task automatic drive(input int first, input int last, input pace_e pace, input bit stop_early);
    int gap;
    for (int index = first; index < last; index++) begin
      if (stop_early && !rst_n) return;
      case (pace)
        PaceRandom: gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : 0;
        PaceFixed: gap = spacing - 1;
        default: gap = 0;
      endcase
      if (gap > 0) begin
        tvalid = 1'b0;
        repeat (gap) @(negedge clk);
      end
      tdata  = beats[index];
      tvalid = 1'b1;
      do @(posedge clk); while (!tready);
      @(negedge clk);
    end
    tvalid = 1'b0;
  endtask

  task automatic wait_frames(input int count, input longint limit);
    longint start = cycle;
    while (frames_seen < count && cycle - start < limit) @(posedge clk);
    if (frames_seen < count) error($sformatf("only %0d of %0d frames", frames_seen, count));
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n  = 1'b0;
    tvalid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_case(input string name, input pace_e pace, input fft_e mode);
    reset_dut();
    load_case(name);
    fft_mode = mode;
    check_frames = 1'b1;
    frame_offset = 0;
    drive(0, beat_count, pace, 1'b0);
    wait_frames(frame_total, 3 * HoldCycles);
    check_frames = 1'b0;
    $display("case %s: %0d frames, %0d stalled beat cycles", name, frames_seen, stalled_beats);
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/pcm/cases";

    // Back-to-back beats across hop boundaries
    stalled_beats = 0;
    run_case("burst", PaceBackToBack, FftAlways);
    if (stalled_beats == 0) error("back-to-back beats never saw backpressure");

    // Random stalls on both sides and RUN toggling
    toggle_run = 1'b1;
    run_case("stall", PaceRandom, FftRandom);
    toggle_run  = 1'b0;

    // Silence, then a -40 dBFS tone
    check_quiet = 1'b1;
    run_case("quiet", PaceRandom, FftAlways);
    check_quiet = 1'b0;
    if (quiet_exp_errors != 0) error("-40 dBFS tone did not give exponent 7");

    // Readouts alone at 75 cycles per beat
    reset_dut();
    load_case("burst");
    fft_mode = FftAlways;
    check_frames = 1'b1;
    @(negedge clk);
    require_ready = 1'b1;
    spacing = ReadoutSpacing;
    drive(0, beat_count, PaceFixed, 1'b0);
    wait_frames(frame_total, HoldCycles);
    require_ready = 1'b0;
    check_frames = 1'b0;
    spacing = MinSpacing;
    $display("case burst: %0d frames at %0d cycles per beat", frames_seen, ReadoutSpacing);

    // Minimum spacing with tv_fft held after every frame
    reset_dut();
    load_case("spacing");
    fft_mode = FftHold;
    check_frames = 1'b1;
    @(negedge clk);
    require_ready = 1'b1;
    drive(0, beat_count, PaceFixed, 1'b0);
    wait_frames(frame_total, 2 * HoldCycles);
    require_ready = 1'b0;
    check_frames  = 1'b0;
    $display("case spacing: %0d frames at %0d cycles per beat", frames_seen, MinSpacing);

    // One hold of the whole budget at the single-hold spacing
    reset_dut();
    load_case("single");
    fft_mode = FftHold;
    hold_every = 1'b0;
    check_frames = 1'b1;
    @(negedge clk);
    require_ready = 1'b1;
    spacing = SingleHoldSpacing;
    drive(0, beat_count, PaceFixed, 1'b0);
    wait_frames(frame_total, 2 * HoldCycles);
    require_ready = 1'b0;
    check_frames = 1'b0;
    hold_every = 1'b1;
    spacing = MinSpacing;
    $display("case single: %0d frames at %0d cycles per beat", frames_seen, SingleHoldSpacing);

    // Reset in the middle of a frame, then a beat in the first cycle after it
    reset_dut();
    load_case("before");
    fft_mode = FftAlways;
    check_frames = 1'b1;
    fork
      drive(0, beat_count, PaceRandom, 1'b1);
      begin
        wait (frames_seen == 1 && sample_index == 200);
        @(negedge clk);
        rst_n = 1'b0;
        check_frames = 1'b0;
      end
    join_any
    wait (!rst_n);
    disable fork;
    tvalid = 1'b0;
    if (frames_seen != 1) error("reset did not land in frame 1");
    repeat (2) @(negedge clk);
    load_case("after");
    check_frames = 1'b1;
    rst_n = 1'b1;
    tdata = beats[0];
    tvalid = 1'b1;
    @(posedge clk);
    if (!tready) error("beat in the first cycle after reset was not taken");
    @(negedge clk);
    tvalid = 1'b0;
    drive(1, beat_count, PaceRandom, 1'b0);
    wait_frames(frame_total, HoldCycles);
    $display("case after reset: %0d frames", frames_seen);

    if (errors == 0) $display("PASS tb_pcm");
    else $display("FAIL tb_pcm (%0d errors)", errors);
    $finish;
  end

endmodule
