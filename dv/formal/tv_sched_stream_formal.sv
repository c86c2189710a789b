// Formal harness for the stream state of tv_sched_stream
module tv_sched_stream_formal #(
    parameter integer LAYERS = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] restart,
    input logic                  model,
    input logic [           4:0] layer,
    input logic                  hop_step,
    input logic                  slot_write,
    input logic [           9:0] slot_word,
    input logic                  slot_bitmap,
    input logic [           9:0] slot_prev,
    input logic                  start,
    input logic                  take,
    input logic [           7:0] words,
    input logic [           9:0] ring_abs,
    input logic [          15:0] span,
    input logic [2*LAYERS*7-1:0] bind_depth,
    input logic [2*LAYERS*3-1:0] bind_kw,
    input logic [  2*LAYERS-1:0] bind_sx2,
    input logic [  2*LAYERS-1:0] bind_every_hop
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  localparam integer ENTRIES = 2 * LAYERS;

  logic [TV_RING_SLOT_W-1:0] wp;
  logic [TV_WARMUP_W-1:0] hop_count;
  logic [TV_ACT_ADDR_W-1:0] next_slot;
  logic next_bitmap;
  logic [TV_ACT_ADDR_W-1:0] next_prev;
  logic next_live;
  logic done;
  logic run;
  logic [TV_ACT_ADDR_W-1:0] in_base;
  logic [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] tap_base;
  logic [TV_STREAM_TAPS-1:0] tap_live;
  logic [TV_RING_SLOT_W-1:0] ring_slot;
  logic [TV_RING_DEPTH_W-1:0] ring_steps;
  logic [TV_ACT_ADDR_W-1:0] ring_top;

  // Descriptor of the layer being addressed
  logic [TV_RING_DEPTH_W-1:0] depth_of[ENTRIES];
  logic [TV_K_W-1:0] kw_of[ENTRIES];
  logic [ENTRIES-1:0] sx2_of;
  logic [ENTRIES-1:0] every_hop_of;

  wire [5:0] current = model ? 6'(LAYERS) + 6'(layer) : 6'(layer);
  wire [TV_RING_DEPTH_W-1:0] depth = depth_of[current];
  wire [TV_K_W-1:0] kw = kw_of[current];
  wire sx2 = sx2_of[current];
  wire every_hop = every_hop_of[current];

  tv_sched_stream dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (restart),
      .model      (model),
      .layer      (layer),
      .wp         (wp),
      .hop_count  (hop_count),
      .hop_step   (hop_step),
      .slot_write (slot_write),
      .slot_word  (slot_word),
      .slot_bitmap(slot_bitmap),
      .next_slot  (next_slot),
      .next_bitmap(next_bitmap),
      .slot_prev  (slot_prev),
      .next_prev  (next_prev),
      .next_live  (next_live),
      .start      (start),
      .take       (take),
      .every_hop  (every_hop),
      .sx2        (sx2),
      .kw         (kw),
      .depth      (depth),
      .words      (words),
      .ring_abs   (ring_abs),
      .span       (span),
      .done       (done),
      .run        (run),
      .in_base    (in_base),
      .tap_base   (tap_base),
      .tap_live   (tap_live),
      .ring_slot  (ring_slot),
      .ring_steps (ring_steps),
      .ring_top   (ring_top)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // A new image, and with it new ring fields, comes only with a restart of
  // its position
  always @(posedge clk) begin
    for (int t = 0; t < ENTRIES; t++) begin
      if (!rst_n || restart[t/LAYERS]) begin
        depth_of[t] <= bind_depth[t*7+:7];
        kw_of[t] <= bind_kw[t*3+:3];
        sx2_of[t] <= bind_sx2[t];
        every_hop_of[t] <= bind_every_hop[t];
      end
    end
  end

  // Reference stream: steps since the restart, saturating at the largest R,
  // and their parity
  logic [TV_RING_DEPTH_W-1:0] count_ref[ENTRIES];
  logic [ENTRIES-1:0] parity_ref;
  wire commit = start && take;
  wire [TV_RING_DEPTH_W-1:0] count_now = count_ref[current];
  wire [TV_RING_DEPTH_W-1:0] count_after =
      (take && count_now != 7'(TV_RING_DEPTH_MAX)) ? count_now + 1'b1 : count_now;
  wire [TV_RING_DEPTH_W-1:0] held_after = (count_after < depth) ? count_after : depth;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < ENTRIES; t++) count_ref[t] <= '0;
      parity_ref <= '0;
    end else begin
      for (int t = 0; t < ENTRIES; t++) begin
        if (restart[t/LAYERS]) begin
          count_ref[t]  <= '0;
          parity_ref[t] <= 1'b0;
        end else if (commit && current == 6'(t)) begin
          count_ref[t]  <= count_after;
          parity_ref[t] <= !parity_ref[t];
        end
      end
    end
  end

  // Expected result of the ring pipeline, four cycles after the start
  logic [4:1] pipe_valid;
  logic [4:1] expect_run;
  logic [4:1] expect_stride2;
  logic [TV_STREAM_TAPS-1:0] expect_before[4:1];
  logic [TV_STREAM_TAPS-1:0] expect_live[4:1];
  logic [TV_RING_DEPTH_W-1:0] expect_count[4:1];
  logic [TV_RING_DEPTH_W-1:0] expect_depth[4:1];
  logic [5:0] expect_entry[4:1];
  logic [TV_STREAM_TAPS-1:0] start_before;
  logic [TV_STREAM_TAPS-1:0] start_live;

  always @(*) begin
    for (int k = 0; k < TV_STREAM_TAPS; k++) begin
      start_before[k] = (k < kw) && (kw - 1 - k >= count_after);
      start_live[k]   = (k < kw) && (kw - 1 - k < held_after);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      expect_run <= '0;
      expect_stride2 <= '0;
      for (int s = 1; s <= 4; s++) begin
        expect_before[s] <= '0;
        expect_live[s]   <= '0;
        expect_count[s]  <= '0;
        expect_depth[s]  <= '0;
        expect_entry[s]  <= '0;
      end
    end else begin
      pipe_valid <= {pipe_valid[3:1], start};
      expect_run <= {
        expect_run[3:1], every_hop ? (count_after != '0) : (take && !(sx2 && parity_ref[current]))
      };
      expect_stride2 <= {expect_stride2[3:1], sx2 && !every_hop && take};
      expect_before[1] <= start_before;
      expect_live[1] <= start_live;
      expect_count[1] <= count_after;
      expect_depth[1] <= depth;
      expect_entry[1] <= current;
      for (int s = 2; s <= 4; s++) begin
        expect_before[s] <= expect_before[s-1];
        expect_live[s]   <= expect_live[s-1];
        expect_count[s]  <= expect_count[s-1];
        expect_depth[s]  <= expect_depth[s-1];
        expect_entry[s]  <= expect_entry[s-1];
      end
    end
  end

  // Caller rules, as tv_sched keeps them. A start or a slot write follows a
  // cycle on the same layer with no write or restart, because the state is
  // read a cycle ahead.
  // The layer stays put while it is in the ring pipeline, and a restart comes
  // at a hop start, when no layer is in it.
  logic [5:0] last_current;
  logic last_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_current <= '0;
      last_write   <= 1'b1;
    end else begin
      last_current <= current;
      last_write   <= commit || (|restart);
    end
  end

  wire in_pipe = |pipe_valid[3:1];

  always @(*) begin
    assume ({1'b0, layer} < 6'(LAYERS));
    for (int t = 0; t < ENTRIES; t++) begin
      assume (depth_of[t] >= 7'd1 && depth_of[t] <= 7'(TV_RING_DEPTH_MAX));
      assume (kw_of[t] >= 3'd1 && kw_of[t] <= 3'd5);
    end
    if (start) assume (current == last_current && !last_write && !in_pipe);
    if (slot_write) assume (current == last_current && !last_write);
    if (in_pipe) assume (current == last_current);
    if (|restart) assume (!start && !in_pipe);
  end

  // Stream state of the tracked layers
  logic [TV_RING_SLOT_W-1:0] wp_of[ENTRIES];
  logic [TV_RING_DEPTH_W-1:0] steps_of[ENTRIES];
  logic [ENTRIES-1:0] phase_of;

  always @(*) begin
    for (int t = 0; t < ENTRIES; t++) begin
      wp_of[t] = dut.wp_mem[(t/LAYERS)*TV_MAX_LAYERS+t%LAYERS];
      steps_of[t] = dut.steps_mem[(t/LAYERS)*TV_MAX_LAYERS+t%LAYERS];
      phase_of[t] = dut.phase_mem[(t/LAYERS)*TV_MAX_LAYERS+t%LAYERS];
    end
  end

  // Write slot, bitmap flag, previous slot and step presence of each layer
  // as the check pass wrote them, whichever model wrote them last. Layer
  // LAYERS is never written, so the last tracked layer must see 0 behind it.
  logic [TV_ACT_ADDR_W-1:0] slot_ref[LAYERS+1];
  logic [LAYERS:0] bitmap_ref;
  logic [TV_ACT_ADDR_W-1:0] prev_ref[LAYERS+1];
  logic [LAYERS:0] present_ref;
  logic [TV_ACT_ADDR_W-1:0] expect_slot;
  logic expect_bitmap;
  logic [TV_ACT_ADDR_W-1:0] expect_prev;
  logic expect_present;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t <= LAYERS; t++) begin
        slot_ref[t] <= '0;
        prev_ref[t] <= '0;
      end
      bitmap_ref <= '0;
      present_ref <= '0;
      expect_slot <= '0;
      expect_bitmap <= 1'b0;
      expect_prev <= '0;
      expect_present <= 1'b0;
    end else begin
      if (slot_write) begin
        slot_ref[layer] <= slot_word;
        bitmap_ref[layer] <= slot_bitmap;
        prev_ref[layer] <= slot_prev;
        present_ref[layer] <= count_now != '0;
      end
      expect_slot <= slot_ref[layer+1];
      expect_bitmap <= bitmap_ref[layer+1];
      expect_prev <= prev_ref[layer+1];
      expect_present <= present_ref[layer+1];
    end
  end

  // Layer 0 of position 0 restarted on an odd step
  logic odd_restart;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) odd_restart <= 1'b0;
    else if (restart[0] && sx2_of[0] && parity_ref[0]) odd_restart <= 1'b1;
  end

  logic [1:0] restart_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_seen <= '0;
    else restart_seen <= restart;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      for (int t = 0; t < ENTRIES; t++) begin
        // Write pointer below R, step count saturating at R
        assert ({1'b0, wp_of[t]} < depth_of[t]);
        assert (steps_of[t] == ((count_ref[t] < depth_of[t]) ? count_ref[t] : depth_of[t]));
        if (count_ref[t] < depth_of[t]) assert ({1'b0, wp_of[t]} == count_ref[t]);
        assert (count_ref[t] <= 7'(TV_RING_DEPTH_MAX));
        if (count_ref[t] < 7'(TV_RING_DEPTH_MAX)) assert (parity_ref[t] == count_ref[t][0]);

        // Phase: parity of the input steps of a stride-2 layer
        assert (phase_of[t] == (sx2_of[t] && parity_ref[t]));

        // Restart clears the whole position in the next cycle
        if (restart_seen[t/LAYERS]) assert (wp_of[t] == '0 && steps_of[t] == '0 && !phase_of[t]);
      end
      if (restart_seen[0]) assert (dut.hops[0] == '0);
      if (restart_seen[1]) assert (dut.hops[1] == '0);

      // The state read for a start is that of its layer, and the first start
      // after a restart sees it cleared
      if (start) assert ({1'b0, wp} < depth);
      if (start && count_now == '0) assert (wp == '0 && dut.steps == '0 && !dut.phase);

      // Slot and bitmap flag of the layer after the one addressed a cycle
      // earlier, as written at its check
      assert (next_slot == expect_slot && next_bitmap == expect_bitmap);
      assert (next_prev == expect_prev && next_live == expect_present);
      for (int t = 0; t <= LAYERS; t++) begin
        assert (dut.slot_cache[t] == slot_ref[t] && dut.bitmap_cache[t] == bitmap_ref[t]);
        assert (dut.prev_cache[t] == prev_ref[t] && dut.live_cache[t] == present_ref[t]);
      end

      // The state read a cycle ahead is that of the layer addressed, unless
      // the layer or the state has just changed
      if (current == last_current && !last_write) assert (dut.steps == steps_of[current]);

      // Run rule and tap mask of the handed layer
      assert (done == pipe_valid[4]);
      if (pipe_valid[4]) begin
        assert (run == expect_run[4]);
        assert ((tap_live & expect_before[4]) == '0);
        assert (tap_live == expect_live[4]);
      end

      // Reachability: a pointer wrap, a pre-start tap beside a live one, a
      // stride-2 layer resting with its count saturated at R = 3 and producing
      // again after it rested, and a restart of a layer with an odd step
      cover (commit && dut.wrap && depth > 7'd2);
      cover (pipe_valid[4] && run && expect_live[4] != '0 && expect_before[4] != '0);
      cover (pipe_valid[4] && expect_stride2[4] && !run && expect_depth[4] == 7'd3 &&
             expect_count[4] == 7'd4);
      cover (pipe_valid[4] && expect_stride2[4] && run && expect_count[4] == 7'd3);
      cover (restart[0] && sx2_of[0] && parity_ref[0]);
      cover (odd_restart && pipe_valid[4] && expect_stride2[4] && run && expect_entry[4] == 6'd0);
      cover (start && next_bitmap && next_slot != '0 && model);
      cover (slot_write && layer == 5'd1 && bitmap_ref[1] && !slot_bitmap);
      cover (start && next_live && !model && layer == 5'd0);
    end
  end

endmodule
