// Activation buffer invariants at the engine boundary, bound into tv_top

module tv_engine_sva (
    input logic        eclk,
    input logic        rst_n,
    input logic        loop_rd_valid,
    input logic        act_rd_ready,
    input logic        loop_rd_buf,
    input logic [ 9:0] loop_rd_word,
    input logic [ 5:0] loop_rd_offset,
    input logic [63:0] loop_rd_mask,
    input logic        loop_rd_bcast,
    input logic        act_out_valid,
    input logic        col_stall,
    input logic        post_wr_valid,
    input logic        post_wr_buf,
    input logic [ 9:0] post_wr_word,
    input logic        post_layer_done,
    input logic        sched_copy_wr_valid,
    input logic [ 9:0] sched_copy_wr_word,
    input logic        sched_ring_rd_valid,
    input logic        mel_ring_rd_ready,
    input logic [ 5:0] sched_ring_rd_band
);

  // Words written by the current producer of each buffer. A producer is one
  // layer's tv_post writes, or one feature copy into buffer 0. The bitmap of a
  // buffer is cleared when a new producer starts writing it.
  bit written[2][768];
  bit post_fresh;
  bit copy_fresh;

  // Reads issued to each buffer and not yet returned by tv_act. A return is
  // counted when tv_act presents a result and the column is not stalled.
  int pending[2];
  bit pending_buf[$];

  int violations;
  bit count_only;

  // The bitmaps are model state, updated in order within one edge
  /* verilator lint_off BLKSEQ */

  initial count_only = $test$plusargs("sva_count_only");

  function automatic void report(string what);
    violations++;
    if (!count_only) $error("%s", what);
  endfunction

  function automatic bit unwritten(bit buffer, int word);
    return word < 768 && !written[buffer][word];
  endfunction

  always @(posedge eclk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        pending[b] = 0;
        for (int w = 0; w < 768; w++) written[b][w] = 1'b0;
      end
      pending_buf.delete();
      post_fresh = 1'b1;
      copy_fresh = 1'b0;
    end else begin
      // A copy starts with its read of band 0
      if (sched_ring_rd_valid && mel_ring_rd_ready && sched_ring_rd_band == 6'd0) copy_fresh = 1'b1;

      if (act_out_valid && !col_stall && pending_buf.size() != 0)
        pending[pending_buf.pop_front()]--;

      // No read of a word before its producer wrote it
      if (loop_rd_valid && act_rd_ready) begin
        automatic int bad_word = -1;
        if (loop_rd_bcast) begin
          if (loop_rd_mask != '1 && unwritten(loop_rd_buf, int'(loop_rd_word)))
            bad_word = int'(loop_rd_word);
        end else begin
          for (int lane = 0; lane < 64; lane++) begin
            automatic int word = int'(loop_rd_word) + ((int'(loop_rd_offset) + lane) >> 6);
            if (!loop_rd_mask[lane] && unwritten(loop_rd_buf, word)) bad_word = word;
          end
        end
        if (bad_word >= 0)
          report($sformatf("read of buffer %0d word %0d before it is written", loop_rd_buf, bad_word
                 ));
        pending_buf.push_back(loop_rd_buf);
        pending[loop_rd_buf]++;
      end

      // Every word written once per producer, and only after the old
      // contents have been read
      if (sched_copy_wr_valid) begin
        if (copy_fresh) begin
          if (pending[0] != 0) report("copy starts while reads of buffer 0 are in flight");
          for (int w = 0; w < 768; w++) written[0][w] = 1'b0;
          copy_fresh = 1'b0;
        end
        if (written[0][sched_copy_wr_word])
          report($sformatf("copy writes word %0d twice", sched_copy_wr_word));
        written[0][sched_copy_wr_word] = 1'b1;
      end

      if (post_wr_valid) begin
        if (post_fresh) begin
          if (pending[post_wr_buf] != 0)
            report($sformatf(
                   "layer starts writing buffer %0d while its reads are in flight", post_wr_buf));
          for (int w = 0; w < 768; w++) written[post_wr_buf][w] = 1'b0;
          post_fresh = 1'b0;
        end
        if (written[post_wr_buf][post_wr_word])
          report($sformatf("layer writes buffer %0d word %0d twice", post_wr_buf, post_wr_word));
        written[post_wr_buf][post_wr_word] = 1'b1;
      end

      if (post_layer_done) post_fresh = 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind tv_top tv_engine_sva u_engine_sva (
    .eclk               (eclk),
    .rst_n              (rst_n),
    .loop_rd_valid      (loop_rd_valid),
    .act_rd_ready       (act_rd_ready),
    .loop_rd_buf        (loop_rd_buf),
    .loop_rd_word       (loop_rd_word),
    .loop_rd_offset     (loop_rd_offset),
    .loop_rd_mask       (loop_rd_mask),
    .loop_rd_bcast      (loop_rd_bcast),
    .act_out_valid      (act_out_valid),
    .col_stall          (col_stall),
    .post_wr_valid      (post_wr_valid),
    .post_wr_buf        (post_wr_buf),
    .post_wr_word       (post_wr_word),
    .post_layer_done    (post_layer_done),
    .sched_copy_wr_valid(sched_copy_wr_valid),
    .sched_copy_wr_word (sched_copy_wr_word),
    .sched_ring_rd_valid(sched_ring_rd_valid),
    .mel_ring_rd_ready  (mel_ring_rd_ready),
    .sched_ring_rd_band (sched_ring_rd_band)
);
