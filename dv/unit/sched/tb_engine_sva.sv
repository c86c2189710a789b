// Self-test of the engine buffer checker: a legal sequence, then one of each fault
`timescale 1ns / 1ps

module tb_engine_sva;

  logic        eclk = 1'b0;
  logic        rst_n = 1'b0;
  logic        loop_rd_valid = 1'b0;
  logic        act_rd_ready = 1'b1;
  logic        loop_rd_buf = 1'b0;
  logic [ 9:0] loop_rd_word = '0;
  logic [ 5:0] loop_rd_offset = '0;
  logic [63:0] loop_rd_mask = '0;
  logic        loop_rd_bcast = 1'b0;
  logic        act_out_valid = 1'b0;
  logic        col_stall = 1'b0;
  logic        post_wr_valid = 1'b0;
  logic        post_wr_buf = 1'b0;
  logic [ 9:0] post_wr_word = '0;
  logic        post_layer_done = 1'b0;
  logic        sched_copy_wr_valid = 1'b0;
  logic [ 9:0] sched_copy_wr_word = '0;
  logic        sched_ring_rd_valid = 1'b0;
  logic        mel_ring_rd_ready = 1'b1;
  logic [ 5:0] sched_ring_rd_band = '0;
  logic        copy_to_buffer1 = 1'b0;
  wire         act_wr_valid = post_wr_valid || sched_copy_wr_valid;
  wire         act_wr_buf = sched_copy_wr_valid ? copy_to_buffer1 : post_wr_buf;
  int          errors = 0;

  // Scheduler side held idle with model 0 bound to slot 0, so only the buffer
  // checks see traffic
  logic        clk;
  logic        sched_busy = 1'b0;
  logic [ 1:0] sched_bound = 2'b01;
  logic [ 3:0] sched_model_slot = 4'b1100;
  logic [ 1:0] sched_slot_sel = 2'd0;
  logic [ 1:0] sched_det_clear = '0;
  logic        sched_err_overrun = 1'b0;
  logic        sched_err_model = 1'b0;
  logic        sched_err_stream = 1'b0;
  logic        sched_lcfg_valid = 1'b0;
  logic        loop_lcfg_ready = 1'b0;
  logic        post_lcfg_ready = 1'b0;
  logic        loop_layer_next = 1'b0;
  logic [ 3:0] sched_lcfg_kind = '0;
  logic [ 2:0] sched_lcfg_kw = '0;
  logic        sched_lcfg_sx2 = 1'b0;
  logic [ 8:0] sched_lcfg_in_ch = '0;
  logic [ 8:0] sched_lcfg_out_ch = '0;
  logic        sched_lcfg_in_buf = 1'b0;
  logic [ 5:0] sched_lcfg_sub_rows = '0;
  logic [ 9:0] sched_lcfg_in_plane_words = '0;
  logic [ 9:0] sched_lcfg_out_plane_words = '0;
  logic        sched_lcfg_in_vector = 1'b0;
  logic        sched_lcfg_stream = 1'b0;
  logic        sched_lcfg_last = 1'b0;
  logic [ 9:0] sched_lcfg_in_base = '0;
  logic [ 9:0] sched_lcfg_out_base = '0;
  logic [49:0] sched_lcfg_tap_base = '0;
  logic [ 4:0] sched_lcfg_tap_live = '0;
  logic [ 5:0] sched_lcfg_ring_slot = '0;
  logic [ 6:0] sched_lcfg_ring_depth = '0;
  logic [ 7:0] sched_lcfg_ring_words = '0;
  logic [ 6:0] sched_lcfg_ring_steps = '0;
  logic [ 9:0] sched_lcfg_ring_top = '0;
  logic [ 6:0] sched_lcfg_tpool_n = '0;
  logic        sched_lcfg_in_bitmap = 1'b0;
  logic [ 7:0] sched_lcfg_step_words = '0;
  logic        sched_lcfg_out_bitmap = 1'b0;
  logic [ 9:0] sched_lcfg_h_base = '0;
  logic        sched_lcfg_h_live = 1'b0;

  always #1.302 eclk = ~eclk;
  assign clk = eclk;

  tv_engine_sva u_check (.*);

  task automatic step();
    @(posedge eclk);
    #0.1;
    loop_rd_valid = 1'b0;
    act_out_valid = 1'b0;
    post_wr_valid = 1'b0;
    post_layer_done = 1'b0;
    sched_copy_wr_valid = 1'b0;
    sched_ring_rd_valid = 1'b0;
  endtask

  task automatic read(bit buffer, int word, int offset, logic [63:0] mask);
    loop_rd_valid = 1'b1;
    loop_rd_buf = buffer;
    loop_rd_word = word[9:0];
    loop_rd_offset = offset[5:0];
    loop_rd_mask = mask;
    step();
    act_out_valid = 1'b1;
    step();
  endtask

  task automatic post_write(bit buffer, int word);
    post_wr_valid = 1'b1;
    post_wr_buf   = buffer;
    post_wr_word  = word[9:0];
    step();
  endtask

  task automatic copy_write(int word);
    sched_copy_wr_valid = 1'b1;
    sched_copy_wr_word  = word[9:0];
    step();
  endtask

  // A depthwise streaming layer of 8 channels at R0 = 20 (a step of three
  // words) whose ring of three slots starts at word 100 of buffer 1, handed
  // to tv_loop with its newest step in slot 0
  task automatic hand_stream(int step_words, int slot_words, bit in_bitmap);
    sched_lcfg_valid = 1'b1;
    loop_lcfg_ready = 1'b1;
    sched_lcfg_stream = 1'b1;
    sched_lcfg_kind = 4'd1;
    sched_lcfg_kw = 3'd3;
    sched_lcfg_in_ch = 9'd8;
    sched_lcfg_out_ch = 9'd8;
    sched_lcfg_in_buf = 1'b1;
    sched_lcfg_sub_rows = 6'd20;
    sched_lcfg_in_plane_words = 10'd1;
    sched_lcfg_out_plane_words = 10'd1;
    sched_lcfg_ring_depth = 7'd3;
    sched_lcfg_ring_words = slot_words[7:0];
    sched_lcfg_ring_slot = 6'd0;
    sched_lcfg_ring_steps = 7'd1;
    sched_lcfg_ring_top = 10'(100 + 2 * slot_words);
    sched_lcfg_in_base = 10'd100;
    sched_lcfg_out_base = 10'd200;
    sched_lcfg_tap_base = 50'(100) << 20;
    sched_lcfg_tap_live = 5'b00100;
    sched_lcfg_in_bitmap = in_bitmap;
    sched_lcfg_step_words = step_words[7:0];
    step();
    sched_lcfg_valid  = 1'b0;
    loop_lcfg_ready   = 1'b0;
    sched_lcfg_stream = 1'b0;
    step();
  endtask

  // A GRU of 16 inputs and 16 units in buffer 1. Its input ring has one slot
  // at word 300, its output ring three slots from word 310. It writes slot
  // out_slot and reads its state from the slot before.
  task automatic hand_gru(int out_slot, bit h_live);
    sched_lcfg_valid = 1'b1;
    loop_lcfg_ready = 1'b1;
    post_lcfg_ready = 1'b1;
    sched_lcfg_stream = 1'b1;
    sched_lcfg_kind = 4'd7;
    sched_lcfg_kw = 3'd1;
    sched_lcfg_in_ch = 9'd16;
    sched_lcfg_out_ch = 9'd16;
    sched_lcfg_in_buf = 1'b1;
    sched_lcfg_in_vector = 1'b1;
    sched_lcfg_in_plane_words = 10'd1;
    sched_lcfg_out_plane_words = 10'd1;
    sched_lcfg_ring_depth = 7'd1;
    sched_lcfg_ring_words = 8'd1;
    sched_lcfg_ring_slot = 6'd0;
    sched_lcfg_ring_steps = 7'd1;
    sched_lcfg_ring_top = 10'd300;
    sched_lcfg_in_base = 10'd300;
    sched_lcfg_out_base = 10'(310 + out_slot);
    sched_lcfg_h_base = 10'(310 + (out_slot + 2) % 3);
    sched_lcfg_h_live = h_live;
    sched_lcfg_step_words = 8'd1;
    sched_lcfg_in_bitmap = 1'b0;
    step();
    sched_lcfg_valid = 1'b0;
    loop_lcfg_ready = 1'b0;
    post_lcfg_ready = 1'b0;
    sched_lcfg_stream = 1'b0;
    sched_lcfg_in_vector = 1'b0;
    step();

    // Layers left queued by the cases above go first
    while (u_check.loop_queue.size() != 0) begin
      loop_layer_next = 1'b1;
      step();
    end
    loop_layer_next = 1'b0;
  endtask

  // A new hop, and the copy that starts model 0 in it
  task automatic next_hop();
    sched_busy = 1'b1;
    step();
    sched_busy = 1'b0;
    step();
    sched_ring_rd_valid = 1'b1;
    sched_ring_rd_band  = 6'd0;
    step();
  endtask

  task automatic expect_count(int count, string where);
    if (u_check.violations != count) begin
      $display("ERROR %s: %0d violations, expected %0d", where, u_check.violations, count);
      errors++;
    end
  endtask

  initial begin
    step();
    rst_n = 1'b1;
    step();

    // Legal: copy, two layers that read only what was written
    sched_ring_rd_valid = 1'b1;
    sched_ring_rd_band  = 6'd0;
    step();
    for (int w = 0; w < 40; w++) copy_write(w);
    for (int w = 0; w < 39; w++) read(0, w, 0, '0);
    read(0, 39, 10, {10'h3ff, 54'd0});
    for (int w = 0; w < 10; w++) post_write(1, w);
    post_layer_done = 1'b1;
    step();
    for (int w = 0; w < 9; w++) read(1, w, 5, '0);
    for (int w = 0; w < 10; w++) post_write(0, w);
    post_layer_done = 1'b1;
    step();
    expect_count(0, "legal sequence");

    // One fault each
    read(1, 20, 0, '0);
    expect_count(1, "read of an unwritten word");
    read(0, 9, 1, '0);
    expect_count(2, "lane reaching an unwritten word");
    post_write(1, 3);
    post_write(1, 3);
    expect_count(3, "word written twice");
    post_layer_done = 1'b1;
    step();

    // An EOP token and a tap wholly in the padding return no lane, so a new
    // producer may start while they are in flight
    loop_rd_valid = 1'b1;
    loop_rd_buf   = 1'b0;
    loop_rd_word  = 10'd0;
    loop_rd_mask  = '1;
    step();
    loop_rd_valid  = 1'b1;
    loop_rd_word   = 10'd1021;
    loop_rd_offset = 6'd60;
    step();
    post_write(0, 0);
    expect_count(3, "write while reads with every lane masked are in flight");
    act_out_valid = 1'b1;
    step();
    act_out_valid = 1'b1;
    step();
    post_layer_done = 1'b1;
    step();

    // A read that returns one lane still holds the next producer off
    loop_rd_valid  = 1'b1;
    loop_rd_word   = 10'd0;
    loop_rd_offset = 6'd0;
    loop_rd_mask   = {1'b0, 63'h7fff_ffff_ffff_ffff};
    step();
    post_write(0, 1);
    expect_count(4, "write while the old reads are in flight");
    act_out_valid = 1'b1;
    step();

    // The same two rules for the copy
    sched_ring_rd_valid = 1'b1;
    step();
    loop_rd_valid = 1'b1;
    loop_rd_mask  = '1;
    step();
    copy_write(5);
    act_out_valid = 1'b1;
    step();
    expect_count(4, "copy while a read with every lane masked is in flight");
    copy_write(5);
    expect_count(5, "copy word written twice");
    copy_to_buffer1 = 1'b1;
    copy_write(6);
    copy_to_buffer1 = 1'b0;
    expect_count(6, "copy into buffer 1");
    sched_ring_rd_valid = 1'b1;
    step();
    loop_rd_valid = 1'b1;
    loop_rd_word  = 10'd5;
    loop_rd_mask  = '0;
    step();
    copy_write(7);
    expect_count(7, "copy while a read of buffer 0 is in flight");
    act_out_valid = 1'b1;
    step();
    sched_slot_sel = 2'd1;
    sched_ring_rd_valid = 1'b1;
    step();
    expect_count(8, "copy with no model bound to the selected slot");

    // Ring bitmaps: the slot must hold the step and its bitmap word, and
    // step_words must be the step's own word count
    sched_slot_sel = 2'd0;
    sched_ring_rd_valid = 1'b1;
    step();
    hand_stream(3, 4, 1'b1);
    hand_stream(3, 3, 1'b0);
    expect_count(8, "streaming layers with legal bitmap fields");
    hand_stream(3, 3, 1'b1);
    expect_count(9, "slot without room for the bitmap word");
    hand_stream(4, 5, 1'b1);
    expect_count(10, "step_words not the step's word count");

    // GRU, first step of a stream: the producer writes the x step, the GRU
    // reads it and its masked state and writes slot 0 of its output ring
    next_hop();
    post_write(1, 300);
    post_layer_done = 1'b1;
    step();
    hand_gru(0, 1'b0);
    read(1, 300, 0, '0);
    read(1, 312, 0, '1);
    post_write(1, 310);
    post_layer_done = 1'b1;
    step();
    expect_count(10, "GRU reading x and a masked state, writing its own buffer");

    // Second step: the state is slot 0, written in the hop before
    next_hop();
    post_write(1, 300);
    post_layer_done = 1'b1;
    step();
    hand_gru(1, 1'b1);
    read(1, 300, 0, '0);
    read(1, 310, 0, {48'hffff_ffff_ffff, 16'h0});
    expect_count(10, "GRU reading its state from the previous slot");
    read(1, 311, 0, '0);
    expect_count(11, "GRU reading the slot it writes");
    read(1, 312, 0, '0);
    expect_count(12, "GRU reading a slot that is neither its input nor its state");
    post_write(0, 311);
    expect_count(13, "GRU writing the other buffer");
    post_write(1, 311);
    post_layer_done = 1'b1;
    step();
    expect_count(13, "GRU writing its new slot");

    // Third step with the state flagged as before the stream start, and a
    // state read in the hop its slot was written
    next_hop();
    post_write(1, 300);
    post_layer_done = 1'b1;
    step();
    hand_gru(2, 1'b0);
    read(1, 311, 0, '0);
    expect_count(14, "GRU reading an unmasked state before the stream start");
    post_write(1, 312);
    post_layer_done = 1'b1;
    step();
    hand_gru(0, 1'b1);
    read(1, 312, 0, '0);
    expect_count(15, "GRU reading a state written in this hop");

    if (errors == 0) $display("PASS engine_sva");
    else $display("FAIL engine_sva");
    $finish;
  end

endmodule
