// Stream state of the two model positions and the ring fields of a streaming
// layer. Every layer keeps the write pointer of its input ring, the steps it
// holds and a phase flop, and every position the hops of its stream. For the
// layer being handed off we advance that state when its input ring got a step,
// decide whether the layer runs, and derive the slot addresses of its taps in
// a four-stage pipeline, with the slot products taken from registers only.
// The check pass also leaves each ring's write slot, previous slot and
// whether it holds a step, which the layer in front of it reads.
module tv_sched_stream (
    clk,
    rst_n,
    restart,
    model,
    layer,
    wp,
    hop_count,
    hop_step,
    slot_write,
    slot_word,
    slot_bitmap,
    next_slot,
    next_bitmap,
    slot_prev,
    next_prev,
    next_live,
    start,
    take,
    every_hop,
    sx2,
    kw,
    depth,
    words,
    ring_abs,
    span,
    done,
    run,
    in_base,
    tap_base,
    tap_live,
    ring_slot,
    ring_steps,
    ring_top
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TV_MODELS-1:0] restart;
  input wire model;
  input wire [TV_SCHED_LAYER_W-1:0] layer;
  output reg [TV_RING_SLOT_W-1:0] wp;
  output wire [TV_WARMUP_W-1:0] hop_count;
  input wire hop_step;

  // Write slots and bitmap flags found by the check pass
  input wire slot_write;
  input wire [TV_ACT_ADDR_W-1:0] slot_word;
  input wire slot_bitmap;
  output reg [TV_ACT_ADDR_W-1:0] next_slot;
  output reg next_bitmap;
  input wire [TV_ACT_ADDR_W-1:0] slot_prev;
  output reg [TV_ACT_ADDR_W-1:0] next_prev;
  output reg next_live;

  // Layer being handed off
  input wire start;
  input wire take;
  input wire every_hop;
  input wire sx2;
  input wire [TV_K_W-1:0] kw;
  input wire [TV_RING_DEPTH_W-1:0] depth;
  input wire [TV_RING_WORDS_W-1:0] words;
  input wire [TV_ACT_ADDR_W-1:0] ring_abs;
  input wire [TV_SCHED_OFFSET_W-1:0] span;
  output reg done;
  output reg run;
  output reg [TV_ACT_ADDR_W-1:0] in_base;
  output reg [TV_STREAM_TAPS*TV_ACT_ADDR_W-1:0] tap_base;
  output reg [TV_STREAM_TAPS-1:0] tap_live;
  output reg [TV_RING_SLOT_W-1:0] ring_slot;
  output reg [TV_RING_DEPTH_W-1:0] ring_steps;
  output reg [TV_ACT_ADDR_W-1:0] ring_top;

  integer e;
  integer m;
  integer k;

  // State per position and layer
  reg [TV_RING_SLOT_W-1:0] wp_mem[0:TV_SCHED_STATE_ENTRIES-1];
  reg [TV_RING_DEPTH_W-1:0] steps_mem[0:TV_SCHED_STATE_ENTRIES-1];
  reg [TV_SCHED_STATE_ENTRIES-1:0] phase_mem;
  reg [TV_WARMUP_W-1:0] hops[0:TV_MODELS-1];
  reg [TV_ACT_ADDR_W-1:0] slot_cache[0:TV_MAX_LAYERS-1];
  reg [TV_MAX_LAYERS-1:0] bitmap_cache;
  reg [TV_ACT_ADDR_W-1:0] prev_cache[0:TV_MAX_LAYERS-1];
  reg [TV_MAX_LAYERS-1:0] live_cache;

  wire [TV_SCHED_LAYER_W:0] entry = {model, layer};
  wire [TV_SCHED_LAYER_W-1:0] layer_after = layer + 1'b1;
  reg [TV_RING_DEPTH_W-1:0] steps;
  reg phase;

  assign hop_count = hops[model];

  // Advanced state, first stage
  wire [TV_RING_DEPTH_W-1:0] last_slot = depth - 1'b1;
  wire wrap = ({{(TV_RING_DEPTH_W - TV_RING_SLOT_W) {1'b0}}, wp} == last_slot);
  wire [TV_RING_SLOT_W-1:0] wp_taken = wrap ? {TV_RING_SLOT_W{1'b0}} : wp + 1'b1;
  wire [TV_RING_DEPTH_W-1:0] steps_taken = (steps >= depth) ? depth : steps + 1'b1;
  wire [TV_RING_DEPTH_W-1:0] steps_now = take ? steps_taken : steps;
  wire [TV_RING_SLOT_W-1:0] newest_old = (wp == {TV_RING_SLOT_W{1'b0}}) ?
      last_slot[TV_RING_SLOT_W-1:0] : wp - 1'b1;
  wire commit = start && take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < TV_SCHED_STATE_ENTRIES; e = e + 1) begin
        wp_mem[e] <= {TV_RING_SLOT_W{1'b0}};
        steps_mem[e] <= {TV_RING_DEPTH_W{1'b0}};
      end
      phase_mem <= {TV_SCHED_STATE_ENTRIES{1'b0}};
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        hops[m] <= {TV_WARMUP_W{1'b0}};
      end
    end else begin
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        if (restart[m]) begin
          for (e = m * TV_MAX_LAYERS; e < (m + 1) * TV_MAX_LAYERS; e = e + 1) begin
            wp_mem[e] <= {TV_RING_SLOT_W{1'b0}};
            steps_mem[e] <= {TV_RING_DEPTH_W{1'b0}};
            phase_mem[e] <= 1'b0;
          end
          hops[m] <= {TV_WARMUP_W{1'b0}};
        end else if (hop_step && (model == m[0]) && (hops[m] != {TV_WARMUP_W{1'b1}})) begin
          hops[m] <= hops[m] + 1'b1;
        end
      end

      if (commit) begin
        wp_mem[entry] <= wp_taken;
        steps_mem[entry] <= steps_taken;
        phase_mem[entry] <= phase ^ sx2;
      end
    end
  end

  // Registered read of the current layer's state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp <= {TV_RING_SLOT_W{1'b0}};
      steps <= {TV_RING_DEPTH_W{1'b0}};
      phase <= 1'b0;
    end else begin
      wp <= wp_mem[entry];
      steps <= steps_mem[entry];
      phase <= phase_mem[entry];
    end
  end

  // Write slots and bitmap flags of the current model, one per layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < TV_MAX_LAYERS; k = k + 1) begin
        slot_cache[k] <= {TV_ACT_ADDR_W{1'b0}};
        prev_cache[k] <= {TV_ACT_ADDR_W{1'b0}};
      end
      bitmap_cache <= {TV_MAX_LAYERS{1'b0}};
      live_cache <= {TV_MAX_LAYERS{1'b0}};
      next_slot <= {TV_ACT_ADDR_W{1'b0}};
      next_bitmap <= 1'b0;
      next_prev <= {TV_ACT_ADDR_W{1'b0}};
      next_live <= 1'b0;
    end else begin
      if (slot_write) begin
        slot_cache[layer]   <= slot_word;
        bitmap_cache[layer] <= slot_bitmap;
        prev_cache[layer]   <= slot_prev;
        live_cache[layer]   <= (steps != {TV_RING_DEPTH_W{1'b0}});
      end
      next_slot   <= slot_cache[layer_after];
      next_bitmap <= bitmap_cache[layer_after];
      next_prev   <= prev_cache[layer_after];
      next_live   <= live_cache[layer_after];
    end
  end

  // Stage A: run decision and newest slot
  reg a_valid;
  reg [TV_RING_SLOT_W-1:0] a_newest;
  reg [TV_RING_DEPTH_W-1:0] a_steps;
  reg a_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_newest <= {TV_RING_SLOT_W{1'b0}};
      a_steps <= {TV_RING_DEPTH_W{1'b0}};
      a_run <= 1'b0;
    end else begin
      a_valid <= start;
      if (start) begin
        a_newest <= take ? wp : newest_old;
        a_steps <= steps_now;
        a_run <= every_hop ? (steps_now != {TV_RING_DEPTH_W{1'b0}}) : (take && !(sx2 && phase));
      end
    end
  end

  // Stage B: slot product and the per-tap distance in words
  wire [TV_SCHED_OFFSET_W-1:0] words_1 = {{(TV_SCHED_OFFSET_W - TV_RING_WORDS_W) {1'b0}}, words};
  wire [TV_SCHED_OFFSET_W-1:0] words_2 = words_1 << 1;
  wire [TV_SCHED_OFFSET_W-1:0] words_4 = words_1 << 2;
  wire [TV_SCHED_OFFSET_W-1:0] words_3 = words_1 + words_2;

  reg b_valid;
  // Legal rings end below word 768, so the offsets keep their low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TV_SCHED_OFFSET_W-1:0] b_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TV_SCHED_OFFSET_W-1:0] b_back[0:TV_STREAM_TAPS-1];
  reg [TV_STREAM_TAPS-1:0] b_wrap;
  reg [TV_STREAM_TAPS-1:0] b_used;
  reg [TV_STREAM_TAPS-1:0] b_live;
  reg [TV_RING_SLOT_W-1:0] b_newest;
  reg [TV_RING_DEPTH_W-1:0] b_steps;
  reg b_run;

  always @(posedge clk or negedge rst_n) begin : b_stage
    reg [TV_K_W-1:0] distance;
    reg [TV_RING_DEPTH_W-1:0] distance_wide;
    if (!rst_n) begin
      b_valid   <= 1'b0;
      b_product <= {TV_SCHED_OFFSET_W{1'b0}};
      for (k = 0; k < TV_STREAM_TAPS; k = k + 1) begin
        b_back[k] <= {TV_SCHED_OFFSET_W{1'b0}};
      end
      b_wrap <= {TV_STREAM_TAPS{1'b0}};
      b_used <= {TV_STREAM_TAPS{1'b0}};
      b_live <= {TV_STREAM_TAPS{1'b0}};
      b_newest <= {TV_RING_SLOT_W{1'b0}};
      b_steps <= {TV_RING_DEPTH_W{1'b0}};
      b_run <= 1'b0;
    end else begin
      b_valid <= a_valid;
      if (a_valid) begin
        b_product <= a_newest * words;
        b_newest <= a_newest;
        b_steps <= a_steps;
        b_run <= a_run;
        for (k = 0; k < TV_STREAM_TAPS; k = k + 1) begin
          distance = kw - 1'b1 - k[TV_K_W-1:0];
          distance_wide = {{(TV_RING_DEPTH_W - TV_K_W) {1'b0}}, distance};
          b_used[k] <= (k[TV_K_W-1:0] < kw) && (distance_wide < depth);
          b_wrap[k] <= ({{(TV_RING_DEPTH_W - TV_RING_SLOT_W) {1'b0}}, a_newest} < distance_wide);
          b_live[k] <= (k[TV_K_W-1:0] < kw) && (distance_wide < a_steps);
          case (distance)
            3'd1: b_back[k] <= words_1;
            3'd2: b_back[k] <= words_2;
            3'd3: b_back[k] <= words_3;
            3'd4: b_back[k] <= words_4;
            default: b_back[k] <= {TV_SCHED_OFFSET_W{1'b0}};
          endcase
        end
      end
    end
  end

  // Stage C: slot offsets inside the ring, wrapped by one ring span
  reg c_valid;
  reg [TV_ACT_ADDR_W-1:0] c_tap[0:TV_STREAM_TAPS-1];
  reg [TV_ACT_ADDR_W-1:0] c_product;
  reg [TV_ACT_ADDR_W-1:0] c_top;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_SCHED_OFFSET_W-1:0] span_top = span - words_1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TV_STREAM_TAPS-1:0] c_live;
  reg [TV_STREAM_TAPS-1:0] c_used;
  reg [TV_RING_SLOT_W-1:0] c_newest;
  reg [TV_RING_DEPTH_W-1:0] c_steps;
  reg c_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      for (k = 0; k < TV_STREAM_TAPS; k = k + 1) begin
        c_tap[k] <= {TV_ACT_ADDR_W{1'b0}};
      end
      c_product <= {TV_ACT_ADDR_W{1'b0}};
      c_top <= {TV_ACT_ADDR_W{1'b0}};
      c_live <= {TV_STREAM_TAPS{1'b0}};
      c_used <= {TV_STREAM_TAPS{1'b0}};
      c_newest <= {TV_RING_SLOT_W{1'b0}};
      c_steps <= {TV_RING_DEPTH_W{1'b0}};
      c_run <= 1'b0;
    end else begin
      c_valid <= b_valid;
      if (b_valid) begin
        for (k = 0; k < TV_STREAM_TAPS; k = k + 1) begin
          if (!b_used[k]) begin
            c_tap[k] <= {TV_ACT_ADDR_W{1'b0}};
          end else if (b_wrap[k]) begin
            c_tap[k] <= b_product[TV_ACT_ADDR_W-1:0] + span[TV_ACT_ADDR_W-1:0] -
                b_back[k][TV_ACT_ADDR_W-1:0];
          end else begin
            c_tap[k] <= b_product[TV_ACT_ADDR_W-1:0] - b_back[k][TV_ACT_ADDR_W-1:0];
          end
        end
        c_product <= b_product[TV_ACT_ADDR_W-1:0];
        c_top <= span_top[TV_ACT_ADDR_W-1:0];
        c_live <= b_live;
        c_used <= b_used;
        c_newest <= b_newest;
        c_steps <= b_steps;
        c_run <= b_run;
      end
    end
  end

  // Stage D: absolute words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      run <= 1'b0;
      in_base <= {TV_ACT_ADDR_W{1'b0}};
      tap_base <= {(TV_STREAM_TAPS * TV_ACT_ADDR_W) {1'b0}};
      tap_live <= {TV_STREAM_TAPS{1'b0}};
      ring_slot <= {TV_RING_SLOT_W{1'b0}};
      ring_steps <= {TV_RING_DEPTH_W{1'b0}};
      ring_top <= {TV_ACT_ADDR_W{1'b0}};
    end else begin
      done <= c_valid;
      if (c_valid) begin
        run <= c_run;
        in_base <= ring_abs + c_product;
        for (k = 0; k < TV_STREAM_TAPS; k = k + 1) begin
          tap_base[k*TV_ACT_ADDR_W+:TV_ACT_ADDR_W] <= c_used[k] ?
              ring_abs + c_tap[k] : {TV_ACT_ADDR_W{1'b0}};
        end
        tap_live   <= c_live;
        ring_slot  <= c_newest;
        ring_steps <= c_steps;
        ring_top   <= ring_abs + c_top;
      end
    end
  end

endmodule
