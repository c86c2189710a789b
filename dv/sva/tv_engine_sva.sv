// Activation buffer invariants at the engine boundary, bound into tv_top

module tv_engine_sva (
    input logic        clk,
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
    input logic        act_wr_valid,
    input logic        act_wr_buf,
    input logic        sched_ring_rd_valid,
    input logic        mel_ring_rd_ready,
    input logic [ 5:0] sched_ring_rd_band,
    input logic        sched_busy,
    input logic [ 1:0] sched_bound,
    input logic [ 3:0] sched_model_slot,
    input logic [ 1:0] sched_slot_sel,
    input logic [ 1:0] sched_det_clear,
    input logic        sched_err_overrun,
    input logic        sched_err_model,
    input logic        sched_err_stream,
    input logic        sched_lcfg_valid,
    input logic        loop_lcfg_ready,
    input logic        post_lcfg_ready,
    input logic        loop_layer_next,
    input logic [ 3:0] sched_lcfg_kind,
    input logic [ 2:0] sched_lcfg_kw,
    input logic        sched_lcfg_sx2,
    input logic [ 8:0] sched_lcfg_in_ch,
    input logic [ 8:0] sched_lcfg_out_ch,
    input logic        sched_lcfg_in_buf,
    input logic [ 5:0] sched_lcfg_sub_rows,
    input logic [ 9:0] sched_lcfg_in_plane_words,
    input logic [ 9:0] sched_lcfg_out_plane_words,
    input logic        sched_lcfg_in_vector,
    input logic        sched_lcfg_stream,
    input logic        sched_lcfg_last,
    input logic [ 9:0] sched_lcfg_in_base,
    input logic [ 9:0] sched_lcfg_out_base,
    input logic [49:0] sched_lcfg_tap_base,
    input logic [ 4:0] sched_lcfg_tap_live,
    input logic [ 5:0] sched_lcfg_ring_slot,
    input logic [ 6:0] sched_lcfg_ring_depth,
    input logic [ 7:0] sched_lcfg_ring_words,
    input logic [ 6:0] sched_lcfg_ring_steps,
    input logic [ 9:0] sched_lcfg_ring_top,
    input logic [ 6:0] sched_lcfg_tpool_n,
    input logic        sched_lcfg_in_bitmap,
    input logic [ 7:0] sched_lcfg_step_words,
    input logic        sched_lcfg_out_bitmap,
    input logic [ 9:0] sched_lcfg_h_base,
    input logic        sched_lcfg_h_live
);

  localparam int KindAvgPool = 3;
  localparam int KindGapool = 4;
  localparam int KindFc = 5;
  localparam int KindTpool = 6;
  localparam int KindGru = 7;

  typedef struct {
    bit        stream;
    bit        last;
    int        kind;
    int        kw;
    bit        sx2;
    int        in_ch;
    int        out_ch;
    bit        in_buf;
    int        sub_rows;
    int        in_plane_words;
    int        out_plane_words;
    bit        in_vector;
    int        in_base;
    int        out_base;
    bit [49:0] tap_base;
    bit [4:0]  tap_live;
    int        ring_slot;
    int        ring_depth;
    int        ring_words;
    int        ring_steps;
    int        ring_top;
    int        tpool_n;
    bit        in_bitmap;
    int        step_words;
    bit        out_bitmap;
    int        h_base;
    bit        h_live;
    int        run;
    int        position;
  } layer_t;

  // Words written by the current producer of each buffer. A producer is one
  // layer's tv_post writes, or one feature copy into buffer 0. The bitmap of a
  // buffer is cleared when a new producer starts writing it. Reads of
  // streaming layers are checked against the stamps below instead.
  bit written[2][768];
  bit post_fresh;
  bit copy_fresh;

  // Reads issued to each buffer and not yet returned by tv_act. A return is
  // counted when tv_act presents a result and the column is not stalled.
  // EOP tokens and taps wholly in the padding leave tv_loop without waiting
  // for the watermark, so a producer may start while they are in flight.
  // They have every lane masked and return no data, so a read like that is
  // queued as -1 and not counted.
  int pending[2];
  int pending_buf[$];

  // Stamp of the last write of every word: the model position and its stream
  // epoch, the hop and the layer run. A word is invalid from the moment its
  // streaming producer takes the layer until that producer writes it.
  bit stamp_valid[2][768];
  int stamp_position[2][768];
  int stamp_epoch[2][768];
  int stamp_hop[2][768];
  int stamp_run[2][768];

  // Layers taken by tv_loop and tv_post, and the ones they work on
  layer_t loop_queue[$];
  layer_t post_queue[$];
  layer_t loop_layer;
  layer_t post_layer;
  bit loop_known;
  bit post_known;
  int runs;

  // Hops, restarts and model stops seen on clk, since a bind's clear can come
  // before the engine clock runs. Each restart request holds the first hop it
  // applies to, and a stop the hop in which its model stopped.
  int hops;
  bit busy_q;
  int hop_model_errors;
  int restart[2][$];
  int stop_hop[2];
  int stream_stop_hop[2];

  // Model of the running copy and its layers, and the stream epoch of each
  // position
  int seq_hop;
  int hop_copies;
  int position;
  bit handed_on;
  int restart_seen[2];
  int epoch[2];
  int stream_copies[2];

  // Rings of the streaming layers seen so far, by model, buffer and last
  // slot, and the steps that the running model put into rings. A step that
  // lands in the ring of a stride-2 layer that is then not handed over was
  // taken on an odd step.
  int ring_first[int];
  int ring_end[int];
  bit ring_sx2[int];
  int steps_buffer[$];
  int steps_word[$];
  int handed[$];

  // Cover flags, each high for one engine cycle
  bit hit_stride2_skip;
  bit hit_stop_skip;
  bit hit_restart_odd;
  bit hit_line_straddle;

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

  // Word addresses wrap at 1024, so a run that starts at byte -1 of word 0
  // is read as word 1023 and its lanes from word 0 on
  function automatic int lane_word(int lane);
    return (int'(loop_rd_word) + ((int'(loop_rd_offset) + lane) >> 6)) % 1024;
  endfunction

  function automatic int ceil64(int value);
    return (value + 63) / 64;
  endfunction

  function automatic bit vector_input(layer_t layer);
    return layer.in_vector || layer.kind == KindFc || layer.kind == KindTpool ||
        layer.kind == KindGru;
  endfunction

  // A GRU writes its output ring in the buffer of its input ring, every
  // other layer the other buffer
  function automatic bit out_buffer(layer_t layer);
    return (layer.kind == KindGru) ? layer.in_buf : !layer.in_buf;
  endfunction

  function automatic int in_step_words(layer_t layer);
    if (vector_input(layer)) return ceil64(layer.in_ch);
    return ceil64(layer.in_plane_words * layer.in_ch * layer.sub_rows);
  endfunction

  function automatic int out_step_words(layer_t layer);
    if (layer.kind == KindGapool || layer.kind == KindFc || layer.kind == KindTpool ||
        layer.kind == KindGru)
      return ceil64(layer.out_ch);
    return ceil64(layer.out_plane_words * layer.out_ch * layer.sub_rows);
  endfunction

  // Words a streaming layer writes into its output slot, the bitmap word included
  function automatic int out_slot_words(layer_t layer);
    return out_step_words(layer) + int'(layer.out_bitmap);
  endfunction

  function automatic int ring_base(layer_t layer);
    return layer.ring_top - (layer.ring_depth - 1) * layer.ring_words;
  endfunction

  function automatic int tap_word(layer_t layer, int kx);
    return int'(layer.tap_base[kx*10+:10]);
  endfunction

  function automatic layer_t config_now();
    layer_t layer;
    layer.stream = sched_lcfg_stream;
    layer.last = sched_lcfg_last;
    layer.kind = int'(sched_lcfg_kind);
    layer.kw = int'(sched_lcfg_kw);
    layer.sx2 = sched_lcfg_sx2;
    layer.in_ch = int'(sched_lcfg_in_ch);
    layer.out_ch = int'(sched_lcfg_out_ch);
    layer.in_buf = sched_lcfg_in_buf;
    layer.sub_rows = int'(sched_lcfg_sub_rows);
    layer.in_plane_words = int'(sched_lcfg_in_plane_words);
    layer.out_plane_words = int'(sched_lcfg_out_plane_words);
    layer.in_vector = sched_lcfg_in_vector;
    layer.in_base = int'(sched_lcfg_in_base);
    layer.out_base = int'(sched_lcfg_out_base);
    layer.tap_base = sched_lcfg_tap_base;
    layer.tap_live = sched_lcfg_tap_live;
    layer.ring_slot = int'(sched_lcfg_ring_slot);
    layer.ring_depth = int'(sched_lcfg_ring_depth);
    layer.ring_words = int'(sched_lcfg_ring_words);
    layer.ring_steps = int'(sched_lcfg_ring_steps);
    layer.ring_top = int'(sched_lcfg_ring_top);
    layer.tpool_n = int'(sched_lcfg_tpool_n);
    layer.in_bitmap = sched_lcfg_in_bitmap;
    layer.step_words = int'(sched_lcfg_step_words);
    layer.out_bitmap = sched_lcfg_out_bitmap;
    layer.h_base = int'(sched_lcfg_h_base);
    layer.h_live = sched_lcfg_h_live;
    layer.run = 0;
    layer.position = 0;
    return layer;
  endfunction

  // Ring fields of a streaming layer as tv_loop takes them
  function automatic void check_ring(layer_t layer);
    int base = ring_base(layer);
    if (layer.ring_depth < 1 || layer.ring_words < 1 || base < 0 ||
        layer.ring_top + layer.ring_words > 768 || layer.ring_slot >= layer.ring_depth) begin
      report($sformatf(
             "streaming layer ring out of range (top %0d, R %0d, Ws %0d, slot %0d)",
             layer.ring_top,
             layer.ring_depth,
             layer.ring_words,
             layer.ring_slot
             ));
      return;
    end
    if (layer.in_base != base + layer.ring_slot * layer.ring_words)
      report($sformatf(
             "streaming layer in_base %0d is not slot %0d of the ring at %0d",
             layer.in_base,
             layer.ring_slot,
             base
             ));
    if (layer.ring_steps < 1 || layer.ring_steps > layer.ring_depth)
      report(
          $sformatf(
          "streaming layer runs with %0d steps in a ring of %0d", layer.ring_steps, layer.ring_depth
          ));
    if (layer.ring_words < in_step_words(layer) + int'(layer.in_bitmap))
      report($sformatf(
             "ring slots of %0d words hold no step of %0d words (bitmap %0d)",
             layer.ring_words,
             in_step_words(
                 layer
             ),
             layer.in_bitmap
             ));
    if (layer.step_words != in_step_words(layer))
      report($sformatf(
             "streaming layer has step_words %0d for a step of %0d words",
             layer.step_words,
             in_step_words(
                 layer
             )
             ));
    if (layer.kind <= KindAvgPool)
      for (int kx = 0; kx < layer.kw; kx++) begin
        automatic int age = layer.kw - 1 - kx;
        automatic int slot = (layer.ring_slot - age + layer.ring_depth) % layer.ring_depth;
        if (layer.tap_live[kx] != (age < layer.ring_steps))
          report($sformatf(
                 "tap %0d has tap_live %0d with %0d steps held",
                 kx,
                 layer.tap_live[kx],
                 layer.ring_steps
                 ));
        else if (layer.tap_live[kx] && tap_word(layer, kx) != base + slot * layer.ring_words)
          report($sformatf(
                 "tap %0d reads word %0d, not slot %0d at word %0d",
                 kx,
                 tap_word(
                     layer, kx
                 ),
                 slot,
                 base + slot * layer.ring_words
                 ));
      end
  endfunction

  // A GRU's read of its state: word 0 of the previous slot of its output
  // ring, in its own buffer, written by this stream in an earlier hop, and
  // never the slot that the GRU writes in this hop
  function automatic string state_read_fault(layer_t layer, bit buffer, int word);
    if (!layer.h_live) return $sformatf("reads its state word %0d before the stream start", word);
    if (!stamp_valid[buffer][word])
      return $sformatf("reads its state word %0d before it was written", word);
    if (stamp_position[buffer][word] != layer.position ||
        stamp_epoch[buffer][word] != epoch[layer.position])
      return $sformatf("reads its state word %0d, not written since the stream start", word);
    if (stamp_hop[buffer][word] == seq_hop)
      return $sformatf("reads its state word %0d, written in this hop", word);
    return "";
  endfunction

  // One unmasked lane of a streaming read: the slot it falls in must hold a
  // step of the current stream that one of the layer's taps needs, and the
  // word must have been written since the stream start
  function automatic string stream_read_fault(layer_t layer, bit buffer, int word);
    int base = ring_base(layer);
    int slot;
    int slot_word;
    int age;
    if (buffer != layer.in_buf)
      return $sformatf("reads buffer %0d, its ring is in buffer %0d", buffer, layer.in_buf);
    if (layer.kind == KindGru) begin
      if (word >= layer.out_base && word < layer.out_base + out_slot_words(layer))
        return $sformatf("reads word %0d of the slot it writes", word);
      if (word == layer.h_base) return state_read_fault(layer, buffer, word);
    end
    if (word < base || word >= base + layer.ring_depth * layer.ring_words)
      return $sformatf(
          "reads word %0d outside its ring of %0d x %0d words at %0d",
          word,
          layer.ring_depth,
          layer.ring_words,
          base
      );
    slot = (word - base) / layer.ring_words;
    slot_word = (word - base) % layer.ring_words;
    age = (layer.ring_slot - slot + layer.ring_depth) % layer.ring_depth;
    if (slot_word >= in_step_words(layer))
      return $sformatf(
          "reads word %0d of slot %0d, past its step of %0d words",
          slot_word,
          slot,
          in_step_words(
              layer
          )
      );
    if (age >= layer.ring_steps)
      return $sformatf(
          "reads slot %0d, %0d steps back, which lies before the stream start", slot, age
      );
    if (layer.kind == KindFc || layer.kind == KindGapool || layer.kind == KindGru) begin
      if (age != 0) return $sformatf("reads slot %0d, %0d steps back, not the newest", slot, age);
    end else if (layer.kind == KindTpool) begin
      if (age >= layer.tpool_n)
        return $sformatf("reads slot %0d, %0d steps back, with N = %0d", slot, age, layer.tpool_n);
    end else if (age >= layer.kw || !layer.tap_live[layer.kw-1-age]) begin
      return $sformatf("reads slot %0d, %0d steps back, through a dead tap", slot, age);
    end
    if (!stamp_valid[buffer][word])
      return $sformatf("reads word %0d before its producer wrote it", word);
    if (stamp_position[buffer][word] != layer.position ||
        stamp_epoch[buffer][word] != epoch[layer.position])
      return $sformatf("reads word %0d, not written since the stream start", word);
    if (age == 0 && layer.kind != KindFc && stamp_hop[buffer][word] != seq_hop)
      return $sformatf("reads word %0d of the newest slot, not written in this hop", word);
    if (age != 0 && stamp_hop[buffer][word] == seq_hop)
      return $sformatf("reads word %0d of a slot %0d steps back, written in this hop", word, age);
    return "";
  endfunction

  function automatic void stamp(bit buffer, int word, int run);
    if (word >= 768) return;
    stamp_valid[buffer][word] = 1'b1;
    stamp_position[buffer][word] = position;
    stamp_epoch[buffer][word] = epoch[position];
    stamp_hop[buffer][word] = seq_hop;
    stamp_run[buffer][word] = run;
  endfunction

  // Model position that tv_sched works on, from the slot it selects. Two
  // positions bound to one slot run one image and pass or fail its checks
  // together, so there the n-th copy or MODEL_BAD of the hop is model n.
  function automatic bit slot_shared();
    return sched_bound == 2'b11 && sched_model_slot[1:0] == sched_model_slot[3:2];
  endfunction

  function automatic int selected_model();
    for (int m = 0; m < 2; m++)
    if (sched_bound[m] && sched_model_slot[m*2+:2] == sched_slot_sel) return m;
    return -1;
  endfunction

  // Restart requests whose hop has come take effect when the model starts.
  // The rings of the old stream are forgotten.
  function automatic void start_model(int m);
    bit restarted = 1'b0;
    int stale[$];
    while (restart_seen[m] < restart[m].size() && restart[m][restart_seen[m]] <= seq_hop) begin
      restart_seen[m]++;
      restarted = 1'b1;
    end
    if (restarted) begin
      if (stream_copies[m] % 2 == 1) hit_restart_odd = 1'b1;
      epoch[m]++;
      stream_copies[m] = 0;
      foreach (ring_first[key]) if (key / 2048 == m) stale.push_back(key);
      foreach (stale[i]) begin
        ring_first.delete(stale[i]);
        ring_end.delete(stale[i]);
        ring_sx2.delete(stale[i]);
      end
    end
    position = m;
  endfunction

  function automatic int ring_key(int m, bit buffer, int top);
    return m * 2048 + int'(buffer) * 1024 + top;
  endfunction

  function automatic bit was_handed(int key);
    foreach (handed[i]) if (handed[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  // A model that stopped at MODEL_BAD or STREAM_BAD skips its layers for
  // that reason alone. After a STREAM_BAD the failing layer's step lies in the
  // ring of the next layer, unless the failing layer was the last.
  function automatic void close_steps();
    if (stop_hop[position] == seq_hop) begin
      if (stream_stop_hop[position] == seq_hop && handed_on) hit_stop_skip = 1'b1;
    end else begin
      foreach (steps_word[i])
      foreach (ring_first[key])
      if (key / 2048 == position && (key / 1024) % 2 == steps_buffer[i] &&
              steps_word[i] >= ring_first[key] && steps_word[i] < ring_end[key] &&
              ring_sx2[key] && !was_handed(
              key
          ))
        hit_stride2_skip = 1'b1;
    end
    steps_buffer.delete();
    steps_word.delete();
    handed.delete();
    handed_on = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hops = 0;
      busy_q = 1'b0;
      hop_model_errors = 0;
      for (int m = 0; m < 2; m++) begin
        restart[m].delete();
        stop_hop[m] = -1;
        stream_stop_hop[m] = -1;
      end
    end else begin
      if (sched_busy && !busy_q) begin
        hops++;
        hop_model_errors = 0;
      end
      busy_q = sched_busy;

      // A bind clears the model at its own hop start, an overrun restarts
      // every stream from the next hop
      for (int m = 0; m < 2; m++) begin
        if (sched_det_clear[m]) restart[m].push_back(hops);
        if (sched_err_overrun) restart[m].push_back(hops + 1);
      end

      // MODEL_BAD and STREAM_BAD restart the failing model from the next hop.
      // A STREAM_BAD comes after the copy of its own model.
      if (sched_err_model || sched_err_stream) begin
        automatic int m = selected_model();
        if (slot_shared()) m = sched_err_model ? hop_model_errors : position;
        if (m < 0 || m > 1) begin
          report($sformatf(
                 "error pulse (MODEL_BAD %0d, STREAM_BAD %0d) with no bound model on slot %0d",
                 sched_err_model,
                 sched_err_stream,
                 sched_slot_sel
                 ));
        end else begin
          restart[m].push_back(hops + 1);
          stop_hop[m] = hops;
          if (sched_err_stream) stream_stop_hop[m] = hops;
        end
        if (sched_err_model) hop_model_errors++;
      end
    end
  end

  always @(posedge eclk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        pending[b] = 0;
        for (int w = 0; w < 768; w++) begin
          written[b][w] = 1'b0;
          stamp_valid[b][w] = 1'b0;
          stamp_run[b][w] = 0;
        end
      end
      pending_buf.delete();
      post_fresh = 1'b1;
      copy_fresh = 1'b0;
      loop_queue.delete();
      post_queue.delete();
      loop_known = 1'b0;
      post_known = 1'b0;
      runs = 0;
      seq_hop = 0;
      hop_copies = 0;
      position = 0;
      handed_on = 1'b0;
      ring_first.delete();
      ring_end.delete();
      ring_sx2.delete();
      steps_buffer.delete();
      steps_word.delete();
      handed.delete();
      for (int m = 0; m < 2; m++) begin
        restart_seen[m] = 0;
        epoch[m] = 0;
        stream_copies[m] = 0;
      end
      hit_stride2_skip = 1'b0;
      hit_stop_skip = 1'b0;
      hit_restart_odd = 1'b0;
      hit_line_straddle = 1'b0;
    end else begin
      hit_stride2_skip = 1'b0;
      hit_stop_skip = 1'b0;
      hit_restart_odd = 1'b0;
      hit_line_straddle = 1'b0;

      // Hop start
      if (hops != seq_hop) begin
        close_steps();
        seq_hop = hops;
        hop_copies = 0;
      end

      // A copy starts with its read of band 0. It also starts the model,
      // whose layers come only after the last write of the model before it.
      if (sched_ring_rd_valid && mel_ring_rd_ready && sched_ring_rd_band == 6'd0) begin
        automatic int m = slot_shared() ? hop_copies : selected_model();
        copy_fresh = 1'b1;
        close_steps();
        hop_copies++;
        if (m < 0 || m > 1) begin
          report($sformatf("copy starts with no bound model on slot %0d", sched_slot_sel));
          m = 0;
        end
        start_model(m);
        stream_copies[position]++;
      end

      if (act_out_valid && !col_stall && pending_buf.size() != 0) begin
        automatic int buffer = pending_buf.pop_front();
        if (buffer >= 0) pending[buffer]--;
      end

      // No read of a word before its producer wrote it
      if (loop_rd_valid && act_rd_ready) begin
        if (loop_known && loop_layer.stream) begin
          automatic string fault = "";
          if (loop_rd_bcast) begin
            if (loop_rd_mask != '1)
              fault = stream_read_fault(loop_layer, loop_rd_buf, int'(loop_rd_word));
          end else begin
            for (int lane = 0; lane < 64 && fault == ""; lane++) begin
              automatic int word = lane_word(lane);
              if (!loop_rd_mask[lane]) fault = stream_read_fault(loop_layer, loop_rd_buf, word);
            end
          end
          if (fault != "")
            report($sformatf(
                   "streaming layer (kind %0d, model %0d) %s",
                   loop_layer.kind,
                   loop_layer.position,
                   fault
                   ));
        end else begin
          automatic int bad_word = -1;
          if (loop_rd_bcast) begin
            if (loop_rd_mask != '1 && unwritten(loop_rd_buf, int'(loop_rd_word)))
              bad_word = int'(loop_rd_word);
          end else begin
            for (int lane = 0; lane < 64; lane++) begin
              automatic int word = lane_word(lane);
              if (!loop_rd_mask[lane] && unwritten(loop_rd_buf, word)) bad_word = word;
            end
          end
          if (bad_word >= 0)
            report($sformatf(
                   "read of buffer %0d word %0d before it is written", loop_rd_buf, bad_word));
        end
        if (loop_rd_mask == '1) begin
          pending_buf.push_back(-1);
        end else begin
          pending_buf.push_back(int'(loop_rd_buf));
          pending[loop_rd_buf]++;
        end
      end

      // Every word written once per producer, and only after the old
      // contents have been read. The copy has no buffer input at tv_act, so
      // its buffer is taken from the write select there.
      if (sched_copy_wr_valid) begin
        if (!act_wr_valid)
          report($sformatf("copy of word %0d makes no write at tv_act", sched_copy_wr_word));
        else if (act_wr_buf)
          report($sformatf("copy of word %0d is written into buffer 1", sched_copy_wr_word));
        if (copy_fresh) begin
          if (pending[0] != 0) report("copy starts while reads of buffer 0 are in flight");
          for (int w = 0; w < 768; w++) written[0][w] = 1'b0;
          copy_fresh = 1'b0;
          runs++;
          steps_buffer.push_back(0);
          steps_word.push_back(int'(sched_copy_wr_word));
        end
        if (written[0][sched_copy_wr_word])
          report($sformatf("copy writes word %0d twice", sched_copy_wr_word));
        written[0][sched_copy_wr_word] = 1'b1;
        stamp(1'b0, int'(sched_copy_wr_word), runs);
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

        // A streaming step lands whole in its own slot, once
        if (post_known && post_layer.stream) begin
          automatic int first = post_layer.out_base;
          automatic int words = out_slot_words(post_layer);
          automatic int word = int'(post_wr_word);
          if (post_wr_buf != out_buffer(post_layer) || word < first || word >= first + words)
            report($sformatf(
                   "streaming layer writes buffer %0d word %0d outside its step of %0d words at buffer %0d word %0d",
                   post_wr_buf,
                   word,
                   words,
                   out_buffer(
                       post_layer
                   ),
                   first
                   ));
          else if (stamp_run[post_wr_buf][word] == post_layer.run)
            report($sformatf(
                   "streaming layer writes buffer %0d word %0d twice in one step", post_wr_buf, word
                   ));
          if (post_layer.kind <= KindAvgPool && ((word - first) * 64) % post_layer.sub_rows != 0)
            hit_line_straddle = 1'b1;
          stamp(post_wr_buf, word, post_layer.run);
        end else begin
          stamp(post_wr_buf, int'(post_wr_word), post_known ? post_layer.run : 0);
        end
      end

      if (post_layer_done) begin
        post_fresh = 1'b1;
        if (post_known && post_layer.stream) begin
          automatic int missing = 0;
          automatic bit buffer = out_buffer(post_layer);
          for (
              int w = post_layer.out_base;
              w < post_layer.out_base + out_slot_words(post_layer) && w < 768;
              w++
          )
          if (stamp_run[buffer][w] != post_layer.run) missing++;
          if (missing != 0)
            report($sformatf(
                   "streaming layer ends with %0d words of its step at buffer %0d word %0d unwritten",
                   missing,
                   buffer,
                   post_layer.out_base
                   ));
        end
        post_known = 1'b0;
      end

      // Layer configs. tv_post works on a layer from its take until its
      // post_layer_done, tv_loop from its loop_layer_next on.
      if (sched_lcfg_valid && loop_lcfg_ready) begin
        automatic layer_t layer = config_now();
        layer.position = position;
        if (!slot_shared() && selected_model() != position)
          report(
              $sformatf(
              "layer handed over on slot %0d after the copy of model %0d", sched_slot_sel, position
              ));
        handed_on = layer.stream && !layer.last;
        if (layer.stream) begin
          automatic int key = ring_key(position, layer.in_buf, layer.ring_top);
          check_ring(layer);
          ring_first[key] = ring_base(layer);
          ring_end[key]   = layer.ring_top + layer.ring_words;
          ring_sx2[key]   = layer.sx2;
          handed.push_back(key);
        end
        loop_queue.push_back(layer);
      end
      if (sched_lcfg_valid && post_lcfg_ready) begin
        automatic layer_t layer = config_now();
        layer.position = position;
        layer.run = ++runs;
        if (layer.stream) begin
          steps_buffer.push_back(int'(out_buffer(layer)));
          steps_word.push_back(layer.out_base);
        end
        if (layer.stream)
          for (int w = layer.out_base; w < layer.out_base + out_slot_words(layer) && w < 768; w++)
          stamp_valid[out_buffer(layer)][w] = 1'b0;
        post_queue.push_back(layer);
      end
      if (loop_layer_next) begin
        loop_known = loop_queue.size() != 0;
        if (loop_known) loop_layer = loop_queue.pop_front();
      end
      if (!post_known && post_queue.size() != 0) begin
        post_layer = post_queue.pop_front();
        post_known = 1'b1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  c_stream_stride2_skip :
  cover property (@(posedge eclk) hit_stride2_skip);

  c_stream_stop_skip :
  cover property (@(posedge eclk) hit_stop_skip);

  c_stream_restart_odd :
  cover property (@(posedge eclk) hit_restart_odd);

  c_stream_line_straddle :
  cover property (@(posedge eclk) hit_line_straddle);

endmodule

bind tv_top tv_engine_sva u_engine_sva (
    .clk                       (clk),
    .eclk                      (eclk),
    .rst_n                     (rst_n),
    .loop_rd_valid             (loop_rd_valid),
    .act_rd_ready              (act_rd_ready),
    .loop_rd_buf               (loop_rd_buf),
    .loop_rd_word              (loop_rd_word),
    .loop_rd_offset            (loop_rd_offset),
    .loop_rd_mask              (loop_rd_mask),
    .loop_rd_bcast             (loop_rd_bcast),
    .act_out_valid             (act_out_valid),
    .col_stall                 (col_stall),
    .post_wr_valid             (post_wr_valid),
    .post_wr_buf               (post_wr_buf),
    .post_wr_word              (post_wr_word),
    .post_layer_done           (post_layer_done),
    .sched_copy_wr_valid       (sched_copy_wr_valid),
    .sched_copy_wr_word        (sched_copy_wr_word),
    .act_wr_valid              (u_act.wr_valid),
    .act_wr_buf                (u_act.wr_buf),
    .sched_ring_rd_valid       (sched_ring_rd_valid),
    .mel_ring_rd_ready         (mel_ring_rd_ready),
    .sched_ring_rd_band        (sched_ring_rd_band),
    .sched_busy                (sched_busy),
    .sched_bound               (sched_bound),
    .sched_model_slot          (sched_model_slot),
    .sched_slot_sel            (sched_slot_sel),
    .sched_det_clear           (sched_det_clear),
    .sched_err_overrun         (sched_err_overrun),
    .sched_err_model           (sched_err_model),
    .sched_err_stream          (sched_err_stream),
    .sched_lcfg_valid          (sched_lcfg_valid),
    .loop_lcfg_ready           (loop_lcfg_ready),
    .post_lcfg_ready           (post_lcfg_ready),
    .loop_layer_next           (loop_layer_next),
    .sched_lcfg_kind           (sched_lcfg_kind),
    .sched_lcfg_kw             (sched_lcfg_kw),
    .sched_lcfg_sx2            (sched_lcfg_sx2),
    .sched_lcfg_in_ch          (sched_lcfg_in_ch),
    .sched_lcfg_out_ch         (sched_lcfg_out_ch),
    .sched_lcfg_in_buf         (sched_lcfg_in_buf),
    .sched_lcfg_sub_rows       (sched_lcfg_sub_rows),
    .sched_lcfg_in_plane_words (sched_lcfg_in_plane_words),
    .sched_lcfg_out_plane_words(sched_lcfg_out_plane_words),
    .sched_lcfg_in_vector      (sched_lcfg_in_vector),
    .sched_lcfg_stream         (sched_lcfg_stream),
    .sched_lcfg_last           (sched_lcfg_last),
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
    .sched_lcfg_out_bitmap     (sched_lcfg_out_bitmap),
    .sched_lcfg_h_base         (sched_lcfg_h_base),
    .sched_lcfg_h_live         (sched_lcfg_h_live)
);
