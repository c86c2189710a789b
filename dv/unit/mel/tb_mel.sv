// tv_mel unit testbench

`timescale 1ns / 1ps

module tb_mel;

  `include "tv_defs.vh"

  localparam int MaxFrames = 72;
  localparam int MaxBins = MaxFrames * 257;
  localparam int MaxFeatures = MaxFrames * 80;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic         fft_bin_valid = 1'b0;
  logic [  8:0] fft_bin_index = '0;
  logic         fft_bin_last = 1'b0;
  logic [ 23:0] fft_bin_re0 = '0;
  logic [ 23:0] fft_bin_im0 = '0;
  logic [ 23:0] fft_bin_re1 = '0;
  logic [ 23:0] fft_bin_im1 = '0;
  logic [  3:0] fft_bin_exp0 = '0;
  logic [  3:0] fft_bin_exp1 = '0;
  wire          mel_bin_ready;

  logic         reg_run = 1'b0;
  logic [ 31:0] reg_mel_floor = '0;
  logic [ 31:0] reg_mel_ctrl = '0;
  logic [ 31:0] reg_mel_scale = '0;
  logic         reg_mtab_wr = 1'b0;
  logic         reg_mtab_rd = 1'b0;
  logic [  8:0] reg_mtab_addr = '0;
  logic [ 31:0] reg_mtab_wdata = '0;
  wire  [ 31:0] mel_mtab_rdata;
  wire          mel_mtab_rvalid;

  wire          mel_frame_valid;
  wire  [ 31:0] mel_frame_hop;
  wire  [ 31:0] mel_hop;
  logic         sched_frame_ack = 1'b0;
  logic         sched_copy_hold = 1'b0;
  logic         sched_ring_rd_valid = 1'b0;
  logic         sched_ring_rd_chan = 1'b0;
  logic [  5:0] sched_ring_rd_band = '0;
  wire          mel_ring_rd_ready;
  wire          mel_ring_rvalid;
  wire  [511:0] mel_ring_rdata;

  always #1 clk = ~clk;

  tv_mel dut (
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

  // Case data
  logic   [ 31:0] config_words          [          5];
  logic   [ 31:0] table_words           [        512];
  logic   [103:0] bin_words             [    MaxBins];
  logic   [  7:0] features              [MaxFeatures];
  int             frame_total;
  string          case_dir;

  // Scoreboard
  int             errors = 0;
  longint         cycle = 0;
  int             writes_seen = 0;
  int             frames_delivered = 0;
  int             frames_acked = 0;
  int             copies_checked = 0;
  int             holds = 0;
  bit             clear_counts = 1'b0;
  logic   [  7:0] ring_model            [          2] [40][64];

  // tv_sched stand-in
  int             ack_delay_max = 20;
  int             hold_percent = 0;
  int             hold_max = 2000;
  bit             read_all = 1'b0;
  bit             read_last = 1'b0;
  bit             frame_valid_q = 1'b0;
  int             rows_in_last_hold = 0;
  int             ack_wait = -1;
  int             hold_left = 0;
  logic   [511:0] copy_queue            [          $];
  int             read_index = 0;

  // Table reads during the walk
  bit             table_reads = 1'b0;
  int             cut_point = 0;
  longint         bins_held = 0;
  bit             table_loaded = 1'b0;
  int             table_expect          [          $];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fft_bin_valid && !mel_bin_ready) bins_held <= bins_held + 1;
  end

  task automatic error(input string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // Handshake outputs stay low in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      if (mel_ring_rd_ready) error("mel_ring_rd_ready high in reset");
      if (mel_ring_rvalid) error("mel_ring_rvalid high in reset");
      if (mel_frame_valid) error("mel_frame_valid high in reset");
      if (mel_mtab_rvalid) error("mel_mtab_rvalid high in reset");
    end
  end

  function automatic logic [511:0] expected_row(input int chan, input int band);
    logic [511:0] row = '0;
    for (int x = 0; x < 64; x++) begin
      int hop = frames_delivered - 63 + x;
      if (hop >= 1) row[8*x+:8] = ring_model[chan][band][(hop-1)%64];
    end
    return row;
  endfunction

  // Feature writes in band order, both channels
  always @(posedge clk) begin
    if (clear_counts) begin
      writes_seen <= 0;
    end else if (rst_n && dut.mel_feat_wr_valid) begin
      automatic int frame = writes_seen / 80;
      automatic int slot = writes_seen % 80;
      automatic logic [7:0] want = features[writes_seen];
      if (dut.mel_feat_wr_chan != slot[0] || dut.mel_feat_wr_band != slot / 2)
        error($sformatf(
              "write %0d went to channel %0d band %0d",
              writes_seen,
              dut.mel_feat_wr_chan,
              dut.mel_feat_wr_band
              ));
      if (dut.mel_feat_wr_hop != frame + 1)
        error($sformatf("write %0d carries hop %0d", writes_seen, dut.mel_feat_wr_hop));
      if (dut.mel_feat_wr_value !== want)
        error($sformatf(
              "frame %0d band %0d channel %0d: feature %0d, expected %0d",
              frame,
              slot / 2,
              slot % 2,
              $signed(
                  dut.mel_feat_wr_value
              ),
              $signed(
                  want
              )
              ));
      ring_model[slot%2][slot/2][frame%64] <= want;
      writes_seen <= writes_seen + 1;
    end
  end

  // Frame-ready, acknowledge, hold and copy reads
  always @(posedge clk) begin
    if (clear_counts || !rst_n) begin
      frames_delivered <= 0;
      frames_acked <= 0;
      ack_wait <= -1;
      hold_left <= 0;
      frame_valid_q <= 1'b0;
      read_all <= 1'b0;
      sched_frame_ack <= 1'b0;
      sched_copy_hold <= 1'b0;
      sched_ring_rd_valid <= 1'b0;
      copy_queue.delete();
    end else begin
      automatic bit accepted = sched_copy_hold && sched_ring_rd_valid && mel_ring_rd_ready;
      automatic int next = read_index + (accepted ? 1 : 0);
      automatic bit reading = read_all ? (next < 80) : (hold_left > 0);

      frame_valid_q   <= mel_frame_valid;
      sched_frame_ack <= 1'b0;

      // Acknowledge after a random delay, sometimes with a hold
      if (mel_frame_valid && !frame_valid_q) begin
        frames_delivered <= frames_delivered + 1;
        if (mel_frame_hop != frames_delivered + 1 || mel_hop != frames_delivered + 1)
          error($sformatf(
                "frame-ready with hop %0d and HOP %0d, expected %0d",
                mel_frame_hop,
                mel_hop,
                frames_delivered + 1
                ));
        ack_wait <= $urandom_range(0, ack_delay_max);
      end else if (ack_wait > 0) begin
        ack_wait <= ack_wait - 1;
      end else if (ack_wait == 0) begin
        ack_wait <= -1;
        sched_frame_ack <= 1'b1;
        frames_acked <= frames_acked + 1;
        if ((read_last && frames_acked + 1 == frame_total) || $urandom_range(
                0, 99
            ) < hold_percent) begin
          sched_copy_hold <= 1'b1;
          read_all <= read_last && frames_acked + 1 == frame_total;
          hold_left <= $urandom_range(1, hold_max);
          read_index <= 0;
          holds++;
        end
      end

      // Returned rows
      if (mel_ring_rvalid) begin
        if (copy_queue.size() == 0) begin
          error("ring data without a request");
        end else begin
          automatic logic [511:0] want = copy_queue.pop_front();
          copies_checked++;
          if (read_all) rows_in_last_hold++;
          if (mel_ring_rdata !== want)
            error($sformatf(
                  "ring row after %0d frames: %0h, expected %0h",
                  frames_delivered,
                  mel_ring_rdata,
                  want
                  ));
        end
      end

      // Row reads while the hold is up
      if (sched_copy_hold) begin
        if (accepted) begin
          copy_queue.push_back(expected_row(sched_ring_rd_chan, sched_ring_rd_band));
          read_index <= next;
        end
        if (hold_left > 0) hold_left <= hold_left - 1;
        if (reading) begin
          sched_ring_rd_valid <= read_all ? 1'b1 : ($urandom_range(0, 2) == 0);
          sched_ring_rd_chan  <= read_all ? next[0] : 1'($urandom_range(0, 1));
          sched_ring_rd_band  <= read_all ? 6'(next / 2) : 6'($urandom_range(0, 39));
        end else begin
          sched_ring_rd_valid <= 1'b0;
          if (!accepted && !sched_ring_rd_valid && copy_queue.size() == 0 && !mel_ring_rvalid)
            sched_copy_hold <= 1'b0;
        end
      end
    end
  end

  // Table reads from APB while frames are walked
  always @(posedge clk) begin
    if (mel_mtab_rvalid && table_reads) begin
      if (table_expect.size() == 0) error("table data without a read");
      else if (mel_mtab_rdata !== table_words[table_expect.pop_front()])
        error("table read during the walk returned the wrong entry");
    end
  end

  task automatic table_write(input int addr, input logic [31:0] data);
    @(negedge clk);
    reg_mtab_addr  = 9'(addr);
    reg_mtab_wdata = data;
    reg_mtab_wr    = 1'b1;
    @(negedge clk);
    reg_mtab_wr = 1'b0;
  endtask

  task automatic table_read(input int addr, output logic [31:0] data);
    @(negedge clk);
    reg_mtab_addr = 9'(addr);
    reg_mtab_rd   = 1'b1;
    @(negedge clk);
    reg_mtab_rd = 1'b0;
    @(posedge clk);
    if (mel_mtab_rvalid) error("table data one cycle early");
    @(posedge clk);
    if (!mel_mtab_rvalid) error("table data not 2 cycles after the read");
    data = mel_mtab_rdata;
  endtask

  task automatic load_table();
    logic [31:0] data;
    for (int index = 0; index < 512; index++) table_write(index, table_words[index]);
    for (int index = 0; index < 512; index++) begin
      table_read(index, data);
      if (data !== table_words[index])
        error($sformatf("table entry %0d reads %08x, expected %08x", index, data, table_words[index]
              ));
    end

    // Writes are ignored while RUN is 1
    reg_run = 1'b1;
    table_write(5, ~table_words[5]);
    reg_run = 1'b0;
    table_read(5, data);
    if (data !== table_words[5]) error("table write while RUN is 1 took effect");
  endtask

  task automatic drive_bins();
    for (int index = 0; index < frame_total * 257; index++) begin
      if ($urandom_range(0, 3) == 0) begin
        fft_bin_valid = 1'b0;
        repeat ($urandom_range(1, 6)) @(negedge clk);
      end
      {fft_bin_exp1, fft_bin_exp0, fft_bin_im1, fft_bin_re1, fft_bin_im0, fft_bin_re0} =
          bin_words[index];
      fft_bin_index = 9'(index % 257);
      fft_bin_last = (index % 257) == 256;
      fft_bin_valid = 1'b1;
      do @(posedge clk); while (!mel_bin_ready);
      @(negedge clk);
    end
    fft_bin_valid = 1'b0;
  endtask

  task automatic drive_table_reads();
    while (table_reads) begin
      automatic int addr = $urandom_range(0, 511);
      repeat ($urandom_range(1, 30)) @(negedge clk);
      if (!table_reads) break;
      reg_mtab_addr = 9'(addr);
      reg_mtab_rd   = 1'b1;
      table_expect.push_back(addr);
      @(negedge clk);
      reg_mtab_rd = 1'b0;
    end
  endtask

  task automatic run_case(input string name, input int delay_max, input int hold_share,
                          input bit walk_reads, input int cut_after = 0);
    longint start;
    logic [31:0] previous_entry = table_words[7];
    @(negedge clk);
    rst_n = 1'b0;
    $readmemh({case_dir, "/", name, ".cfg"}, config_words);
    $readmemh({case_dir, "/", name, ".tab"}, table_words);
    $readmemh({case_dir, "/", name, ".bins"}, bin_words);
    $readmemh({case_dir, "/", name, ".feat"}, features);
    frame_total   = int'(config_words[0]);
    reg_mel_floor = config_words[1];
    reg_mel_ctrl  = config_words[2];
    reg_mel_scale = config_words[3];
    ack_delay_max = delay_max;
    hold_percent  = hold_share;
    clear_counts  = 1'b1;
    repeat (3) @(negedge clk);
    clear_counts = 1'b0;

    // A table read in the first cycle after reset sees the table kept through it
    rst_n = 1'b1;
    reg_mtab_addr = 9'd7;
    reg_mtab_rd = 1'b1;
    @(negedge clk);
    reg_mtab_rd = 1'b0;
    repeat (2) @(posedge clk);
    if (table_loaded && (!mel_mtab_rvalid || mel_mtab_rdata !== previous_entry))
      error("table read in the first cycle after reset failed");

    load_table();
    table_loaded = 1'b1;
    repeat (4) @(negedge clk);
    table_reads = walk_reads;
    cut_point   = cut_after;
    if (cut_point > 0) begin
      fork
        drive_bins();
        begin
          wait (writes_seen >= cut_point);
          @(negedge clk);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      table_reads   = 1'b0;
      fft_bin_valid = 1'b0;
      if (writes_seen != cut_point) error("reset did not stop the ring writes");
      return;
    end
    fork
      drive_bins();
      drive_table_reads();
    join_any
    start = cycle;
    while ((frames_acked < frame_total || writes_seen < 80 * frame_total ||
            sched_copy_hold) && cycle - start < 400_000)
      @(posedge clk);
    table_reads = 1'b0;
    wait fork;
    repeat (4) @(posedge clk);
    table_expect.delete();
    if (frames_acked != frame_total || writes_seen != 80 * frame_total)
      error($sformatf("case %s: %0d frames, %0d writes", name, frames_acked, writes_seen));
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/mel/cases";

    run_case("bank", 20, 0, 1'b1);
    $display("case bank: %0d frames", frames_acked);
    run_case("offset", 0, 30, 1'b0);
    $display("case offset: %0d frames", frames_acked);
    run_case("unsorted", 50, 0, 1'b1);
    $display("case unsorted: %0d frames", frames_acked);
    read_last = 1'b1;
    bins_held = 0;
    run_case("ring", 100, 50, 1'b0);
    if (bins_held == 0) error("bins never waited for a held frame");
    $display("case ring: %0d frames, %0d holds, %0d rows checked", frames_acked, holds,
             copies_checked);

    if (rows_in_last_hold != 80) error($sformatf("last hold read %0d rows", rows_in_last_hold));
    read_last = 1'b0;

    // Reset in the middle of a frame's ring writes, then a fresh stream over old ring data
    run_case("bank", 10, 0, 1'b0, 3 * 80 + 37);
    $display("case bank cut by reset after %0d writes", writes_seen);
    copies_checked = 0;
    run_case("offset", 10, 100, 1'b0);
    $display("case offset after reset: %0d frames, %0d rows checked", frames_acked, copies_checked);
    if (copies_checked == 0) error("no ring rows read after reset");

    if (errors == 0) $display("PASS tb_mel");
    else $display("FAIL tb_mel (%0d errors)", errors);
    $finish;
  end

endmodule
