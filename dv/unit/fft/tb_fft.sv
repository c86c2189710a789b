// tv_fft unit testbench, compares every bin with the bit-accurate model
module tb_fft;

  localparam int N = 512;
  localparam int BINS = 257;
  localparam int MAX_FRAMES = 64;
  localparam int ABORT_FRAME = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic fft_in_ready;
  logic pcm_frame_valid = 1'b0;
  logic pcm_frame_first = 1'b0;
  logic pcm_frame_last = 1'b0;
  logic [17:0] pcm_frame_re = '0;
  logic [17:0] pcm_frame_im = '0;
  logic [3:0] pcm_frame_exp0 = '0;
  logic [3:0] pcm_frame_exp1 = '0;
  logic fft_bin_valid;
  logic mel_bin_ready = 1'b0;
  logic [8:0] fft_bin_index;
  logic fft_bin_last;
  logic [23:0] fft_bin_re0;
  logic [23:0] fft_bin_im0;
  logic [23:0] fft_bin_re1;
  logic [23:0] fft_bin_im1;
  logic [3:0] fft_bin_exp0;
  logic [3:0] fft_bin_exp1;

  tv_fft dut (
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

  // Vectors from the model
  logic [17:0] in_re[MAX_FRAMES][N];
  logic [17:0] in_im[MAX_FRAMES][N];
  logic [3:0] in_exp0[MAX_FRAMES];
  logic [3:0] in_exp1[MAX_FRAMES];
  logic [23:0] exp_bin[MAX_FRAMES][BINS][4];
  int frames;

  task automatic load_vectors(input string in_path, input string expected_path);
    int fd_in, fd_exp, count;
    logic [23:0] a, b, c, d;
    logic [3:0] e0, e1;
    fd_in  = $fopen(in_path, "r");
    fd_exp = $fopen(expected_path, "r");
    if (fd_in == 0 || fd_exp == 0) $fatal(1, "cannot open vector files");
    frames = 0;
    while (frames < MAX_FRAMES) begin
      for (int n = 0; n < N; n++) begin
        count = $fscanf(fd_in, "%h %h %h %h\n", a, b, e0, e1);
        if (count != 4) break;
        in_re[frames][n] = a[17:0];
        in_im[frames][n] = b[17:0];
        in_exp0[frames]  = e0;
        in_exp1[frames]  = e1;
      end
      if (count != 4) break;
      for (int k = 0; k < BINS; k++) begin
        count = $fscanf(fd_exp, "%h %h %h %h %h %h\n", a, b, c, d, e0, e1);
        if (count != 6) $fatal(1, "short expected file");
        exp_bin[frames][k] = '{a, b, c, d};
      end
      frames++;
    end
    $fclose(fd_in);
    $fclose(fd_exp);
  endtask

  // Phase of the run: 0 ready always high and frames back to back, 1 random
  // ready and gaps, 2 long ready stalls so frames queue behind the split
  function automatic int phase_of(input int frame);
    return frame < 8 ? 0 : (frame < 16 ? 1 : 2);
  endfunction

  int out_frame = 0;
  int out_bin = 0;
  int errors = 0;
  int received = 0;
  int stall_left = 0;
  int fd_out;
  longint cycle = 0;
  longint start_cycle[MAX_FRAMES];
  longint first_bin_latency = -1;
  longint ready_latency = -1;
  bit aborted[MAX_FRAMES];
  int overlapped = 0;
  int stalled = 0;
  bit violate;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog, far beyond the longest stall pattern
  always @(posedge clk) begin
    if (cycle == 1_000_000) begin
      $display("ERROR timeout, frame %0d bin %0d", out_frame, out_bin);
      $display("FAIL tb_fft (timeout)");
      $finish;
    end
  end

  // tv_mel side
  int mel_phase;
  assign mel_phase = phase_of(out_frame);

  always @(negedge clk) begin
    case (mel_phase)
      0: mel_bin_ready <= 1'b1;
      1: mel_bin_ready <= ($urandom_range(0, 1) == 1);
      default: begin
        if (stall_left > 0) begin
          stall_left <= stall_left - 1;
          mel_bin_ready <= 1'b0;
        end else begin
          mel_bin_ready <= 1'b1;
          if ($urandom_range(0, 99) < 2) stall_left <= $urandom_range(200, 1500);
        end
      end
    endcase
  end

  // Cases the run must reach
  always @(posedge clk) begin
    if (rst_n && fft_bin_valid && !mel_bin_ready) stalled++;
    if (rst_n && pcm_frame_valid && pcm_frame_first && fft_bin_valid) overlapped++;
  end

  // Bin checker
  always @(posedge clk) begin
    if (rst_n && fft_bin_valid && mel_bin_ready) begin
      while (out_frame < frames && aborted[out_frame]) out_frame++;
      if (out_frame >= frames) begin
        $display("ERROR unexpected bin %0d after the last frame", fft_bin_index);
        errors++;
      end else begin
        if (out_frame == 0 && out_bin == 0) first_bin_latency = cycle - start_cycle[0];
        if (fft_bin_index != out_bin[8:0] || fft_bin_last != (out_bin == BINS - 1) ||
            fft_bin_exp0 != in_exp0[out_frame] || fft_bin_exp1 != in_exp1[out_frame] ||
            fft_bin_re0 != exp_bin[out_frame][out_bin][0] ||
            fft_bin_im0 != exp_bin[out_frame][out_bin][1] ||
            fft_bin_re1 != exp_bin[out_frame][out_bin][2] ||
            fft_bin_im1 != exp_bin[out_frame][out_bin][3]) begin
          if (errors < 10)
            $display(
                "ERROR frame %0d bin %0d: got %0d %h %h %h %h e%0d/%0d expected %h %h %h %h e%0d/%0d",
                out_frame,
                out_bin,
                fft_bin_index,
                fft_bin_re0,
                fft_bin_im0,
                fft_bin_re1,
                fft_bin_im1,
                fft_bin_exp0,
                fft_bin_exp1,
                exp_bin[out_frame][out_bin][0],
                exp_bin[out_frame][out_bin][1],
                exp_bin[out_frame][out_bin][2],
                exp_bin[out_frame][out_bin][3],
                in_exp0[out_frame],
                in_exp1[out_frame]
            );
          errors++;
        end
        $fwrite(fd_out, "%0d %0d %h %h %h %h\n", out_frame, out_bin, fft_bin_re0, fft_bin_im0,
                fft_bin_re1, fft_bin_im1);
        received++;
        if (out_bin == BINS - 1) begin
          out_bin = 0;
          out_frame++;
        end else begin
          out_bin++;
        end
      end
    end
  end

  task automatic drive_frame(input int frame, input bit abort);
    for (int n = 0; n < N; n++) begin
      pcm_frame_valid <= 1'b1;
      pcm_frame_first <= (n == 0);
      pcm_frame_last <= (n == N - 1);
      pcm_frame_re <= in_re[frame][n];
      pcm_frame_im <= in_im[frame][n];
      pcm_frame_exp0 <= in_exp0[frame];
      pcm_frame_exp1 <= in_exp1[frame];
      @(posedge clk);
      if (n == 0) start_cycle[frame] = cycle;
      if (abort && n == 300) begin
        rst_n <= 1'b0;
        break;
      end
      @(negedge clk);
    end
    pcm_frame_valid <= 1'b0;
    pcm_frame_first <= 1'b0;
    pcm_frame_last  <= 1'b0;
  endtask

  initial begin
    string in_path, expected_path, out_path;
    int gap;
    if (!$value$plusargs("in=%s", in_path)) in_path = "fft_in.hex";
    if (!$value$plusargs("expected=%s", expected_path)) expected_path = "fft_expected.hex";
    if (!$value$plusargs("out=%s", out_path)) out_path = "fft_out.txt";
    violate = $test$plusargs("violate");
    load_vectors(in_path, expected_path);
    fd_out = $fopen(out_path, "w");
    $display("frames %0d", frames);

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    for (int f = 0; f < frames; f++) begin
      @(negedge clk);
      // The checker must catch a frame that starts while tv_fft is busy
      while (!fft_in_ready && !(violate && f == 2)) @(negedge clk);

      // Reset in the middle of a frame, once everything before it is out
      if (f == ABORT_FRAME) begin
        while (out_frame < f) @(negedge clk);
        aborted[f] = 1'b1;
        drive_frame(f, 1'b1);
        repeat (3) @(negedge clk);
        rst_n <= 1'b1;
        continue;
      end

      // tv_pcm needs some cycles between seeing ready and the first sample
      gap = phase_of(f) == 1 ? $urandom_range(0, 60) : 0;
      repeat (gap) begin
        @(negedge clk);
        if (!fft_in_ready) begin
          $display("ERROR fft_in_ready fell before frame %0d started", f);
          errors++;
        end
      end
      drive_frame(f, 1'b0);
      if (f == 0) begin
        while (!fft_in_ready) @(negedge clk);
        ready_latency = cycle - start_cycle[0];
      end
    end

    while (out_frame < frames) begin
      @(negedge clk);
      while (out_frame < frames && aborted[out_frame]) out_frame++;
    end
    repeat (3000) @(negedge clk);

    $fclose(fd_out);
    $display("bins %0d, first bin %0d cycles after the first sample, ready again after %0d",
             received, first_bin_latency, ready_latency);
    $display("stalled bins %0d, frames started during a split %0d", stalled, overlapped);
    if (stalled == 0 || overlapped == 0) begin
      $display("ERROR backpressure or overlapping frames not reached");
      errors++;
    end
    if (received != (frames - 1) * BINS) begin
      $display("ERROR received %0d bins, expected %0d", received, (frames - 1) * BINS);
      errors++;
    end
    if (errors == 0) $display("PASS tb_fft");
    else $display("FAIL tb_fft (%0d errors)", errors);
    $finish;
  end

endmodule
