// Stream state and write slots of tv_sched_stream against the checker's own
// step counts and write record

module tv_sched_stream_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] restart,
    input logic [ 5:0] entry,
    input logic [ 4:0] layer,
    input logic        start,
    input logic        take,
    input logic        commit,
    input logic        in_pipe,
    input logic        every_hop,
    input logic        sx2,
    input logic [ 2:0] kw,
    input logic [ 6:0] depth,
    input logic [ 5:0] wp,
    input logic [ 6:0] steps,
    input logic        phase,
    input logic        wrap,
    input logic [ 5:0] wp_taken,
    input logic [ 6:0] steps_taken,
    input logic [ 5:0] wp_mem      [64],
    input logic [ 6:0] steps_mem   [64],
    input logic [63:0] phase_mem,
    input logic [15:0] hops        [ 2],
    input logic        done,
    input logic        run,
    input logic [ 4:0] tap_live,
    input logic        slot_write,
    input logic [ 9:0] slot_word,
    input logic        slot_bitmap,
    input logic [ 9:0] slot_cache  [32],
    input logic [31:0] bitmap_cache,
    input logic [ 9:0] next_slot,
    input logic        next_bitmap,
    input logic [ 9:0] slot_prev,
    input logic [ 9:0] next_prev,
    input logic        next_live
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Steps since the restart, saturating at the largest R, their parity, and
  // the ring fields each layer was started with
  logic [6:0] count[64];
  logic [63:0] parity;
  logic [63:0] known;
  logic [6:0] depth_seen[64];
  logic [2:0] kw_seen[64];
  logic [63:0] sx2_seen;
  logic [63:0] every_hop_seen;

  wire [6:0] count_now = count[entry];
  wire [6:0] count_after = (take && count_now != 7'd64) ? count_now + 7'd1 : count_now;
  wire [6:0] held_after = (count_after < depth) ? count_after : depth;
  wire expect_run = every_hop ? (count_after != 7'd0) : (take && !(sx2 && parity[entry]));
  wire stride2 = sx2 && !every_hop && take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 64; e++) begin
        count[e] <= 7'd0;
        depth_seen[e] <= 7'd0;
        kw_seen[e] <= 3'd0;
      end
      parity <= '0;
      known <= '0;
      sx2_seen <= '0;
      every_hop_seen <= '0;
    end else begin
      for (int e = 0; e < 64; e++) begin
        if (restart[e/32]) begin
          count[e]  <= 7'd0;
          parity[e] <= 1'b0;
          known[e]  <= 1'b0;
        end
      end
      if (start) begin
        known[entry] <= 1'b1;
        depth_seen[entry] <= depth;
        kw_seen[entry] <= kw;
        sx2_seen[entry] <= sx2;
        every_hop_seen[entry] <= every_hop;
      end
      if (commit) begin
        count[entry]  <= count_after;
        parity[entry] <= !parity[entry];
      end
    end
  end

  // Taps of the handed layer that lie before the restart, and the live ones
  logic [4:0] tap_before;
  logic [4:0] tap_expected;

  always_comb begin
    for (int k = 0; k < 5; k++) begin
      tap_before[k]   = (k < int'(kw)) && (int'(kw) - 1 - k >= int'(count_after));
      tap_expected[k] = (k < int'(kw)) && (int'(kw) - 1 - k < int'(held_after));
    end
  end

  // State of every layer against the count
  logic ring_ok;
  logic steps_ok;
  logic phase_ok;
  logic [1:0] position_clear;

  always_comb begin
    ring_ok  = 1'b1;
    steps_ok = 1'b1;
    phase_ok = 1'b1;
    for (int e = 0; e < 64; e++) begin
      if (known[e] ? ({1'b0, wp_mem[e]} >= depth_seen[e]) : (wp_mem[e] != 6'd0)) ring_ok = 1'b0;
      if (steps_mem[e] != (!known[e] ? 7'd0 :
          (count[e] < depth_seen[e]) ? count[e] : depth_seen[e])) begin
        steps_ok = 1'b0;
      end
      if (phase_mem[e] != (known[e] && sx2_seen[e] && parity[e])) phase_ok = 1'b0;
    end
    for (int m = 0; m < 2; m++) begin
      position_clear[m] = (phase_mem[m*32+:32] == 32'd0) && (hops[m] == 16'd0);
      for (int e = m * 32; e < (m + 1) * 32; e++) begin
        if (wp_mem[e] != 6'd0 || steps_mem[e] != 7'd0) position_clear[m] = 1'b0;
      end
    end
  end

  // Caller rules: the state is read a cycle ahead of the start, the layer and
  // its ring fields stay put in the ring pipeline, a restart finds it empty,
  // and ring fields change only with a restart
  a_start_fresh :
  assert property (start |-> $stable(entry) && !$past(commit) && !$past(|restart));
  a_pipe_held :
  assert property (in_pipe |-> $stable(entry) && $stable({every_hop, sx2, kw, depth}));
  a_restart_idle :
  assert property (|restart |-> !start && !in_pipe);
  a_fields_kept :
  assert property (start && known[entry] |-> depth == depth_seen[entry] && kw == kw_seen[entry] &&
      sx2 == sx2_seen[entry] && every_hop == every_hop_seen[entry]);

  // Write pointer below R
  a_wp_in_ring :
  assert property (commit |-> {1'b0, wp_taken} < depth);
  a_wp_read :
  assert property (start |-> {1'b0, wp} < depth);
  a_ring_state :
  assert property (ring_ok);
  a_steps_saturate :
  assert property (commit |-> steps_taken <= depth && steps_taken != 7'd0);
  a_steps_state :
  assert property (steps_ok);

  // Phase toggles with every input step of a stride-2 layer, and the layer
  // produces exactly when it was 0
  a_phase_state :
  assert property (phase_ok);
  a_phase_with_step :
  assert property ($changed(phase_mem) |-> $past(|restart || (commit && sx2)));
  a_phase_read :
  assert property (start |-> phase == (sx2 && parity[entry]));

  a_run_rule :
  assert property (done |-> run == $past(expect_run, 4));
  a_done_follows :
  assert property (start |-> ##4 done);
  a_done_start :
  assert property (done |-> $past(start, 4));

  // A restart clears the position for the next cycle, so the first start
  // after it reads slot 0, no steps and phase 0
  a_restart_clears0 :
  assert property (restart[0] |=> position_clear[0]);
  a_restart_clears1 :
  assert property (restart[1] |=> position_clear[1]);
  a_restart_first :
  assert property (start && count_now == 7'd0 |-> wp == 6'd0 && steps == 7'd0 && !phase);

  // Taps of steps before the restart are not live
  a_taps_before :
  assert property (done |-> (tap_live & $past(tap_before, 4)) == 5'd0);
  a_taps_live :
  assert property (done |-> tap_live == $past(tap_expected, 4));

  // Write slot, bitmap flag, previous slot and step presence of each layer
  // as last written, by either model, kept apart from the design's caches.
  // A ring holds a step of the stream when the checker's count is not 0.
  logic [9:0] slot_ref[32];
  logic [31:0] bitmap_ref;
  logic [9:0] prev_ref[32];
  logic [31:0] live_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 32; k++) begin
        slot_ref[k] <= 10'd0;
        prev_ref[k] <= 10'd0;
      end
      bitmap_ref <= '0;
      live_ref   <= '0;
    end else if (slot_write) begin
      slot_ref[layer]   <= slot_word;
      bitmap_ref[layer] <= slot_bitmap;
      prev_ref[layer]   <= slot_prev;
      live_ref[layer]   <= count_now != 7'd0;
    end
  end

  // Layer 31 is left out because no layer follows it. The design's index
  // wraps to layer 0 there, and tv_sched takes OUT_BASE for a last layer.
  wire followed = layer != 5'd31;
  wire [4:0] layer_after = layer + 5'd1;
  wire [9:0] slot_ahead = slot_ref[layer_after];
  wire bitmap_ahead = bitmap_ref[layer_after];
  wire [9:0] prev_ahead = prev_ref[layer_after];
  wire live_ahead = live_ref[layer_after];

  logic caches_ok;

  always_comb begin
    caches_ok = bitmap_cache == bitmap_ref;
    for (int k = 0; k < 32; k++) begin
      if (slot_cache[k] != slot_ref[k]) caches_ok = 1'b0;
    end
  end

  // Next layer's slot and flag, a cycle after the address
  a_next_slot :
  assert property (followed |=> next_slot == $past(slot_ahead));
  a_next_bitmap :
  assert property (followed |=> next_bitmap == $past(bitmap_ahead));
  a_slot_caches :
  assert property (caches_ok);

  // A GRU's state: the previous slot of its output ring, and whether that
  // ring holds a step of the current stream
  a_next_prev :
  assert property (followed |=> next_prev == $past(prev_ahead));
  a_next_live :
  assert property (followed |=> next_live == $past(live_ahead));
  a_slot_write_held :
  assert property (slot_write |-> $stable(entry) && !$past(commit) && !$past(|restart));
  a_next_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> next_slot == 10'd0 && !next_bitmap);

  c_restart_state :
  cover property (restart[0] && !position_clear[0]);
  c_stride2_run :
  cover property ((start && stride2 && !phase) ##4 (done && run));
  c_stride2_rest :
  cover property ((start && stride2 && phase) ##4 (done && !run));
  c_wrap :
  cover property (commit && wrap && depth > 7'd1);
  c_stride2_wrap :
  cover property (commit && sx2 && wp_taken == 6'd0);
  c_tap_before :
  cover property (start && expect_run && tap_before != 5'd0);
  c_next_bitmap :
  cover property (start && next_bitmap && next_slot != 10'd0);
  c_next_live :
  cover property (start && next_live && next_prev != 10'd0);

endmodule

bind tv_sched_stream tv_sched_stream_sva u_stream_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart     (restart),
    .entry       (entry),
    .layer       (layer),
    .start       (start),
    .take        (take),
    .commit      (commit),
    .in_pipe     (a_valid || b_valid || c_valid),
    .every_hop   (every_hop),
    .sx2         (sx2),
    .kw          (kw),
    .depth       (depth),
    .wp          (wp),
    .steps       (steps),
    .phase       (phase),
    .wrap        (wrap),
    .wp_taken    (wp_taken),
    .steps_taken (steps_taken),
    .wp_mem      (wp_mem),
    .steps_mem   (steps_mem),
    .phase_mem   (phase_mem),
    .hops        (hops),
    .done        (done),
    .run         (run),
    .tap_live    (tap_live),
    .slot_write  (slot_write),
    .slot_word   (slot_word),
    .slot_bitmap (slot_bitmap),
    .slot_cache  (slot_cache),
    .bitmap_cache(bitmap_cache),
    .next_slot   (next_slot),
    .next_bitmap (next_bitmap),
    .slot_prev   (slot_prev),
    .next_prev   (next_prev),
    .next_live   (next_live)
);
