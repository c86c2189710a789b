// Hop side of the scheduler. We answer every frame from tv_mel, start a hop
// when none runs, time it to its last decision and keep the engine clock open
// for the hop and a short tail. Beside that we count the layers tv_loop issues
// and builds masks for, and the layers tv_post finishes, to give the read and
// builder watermarks, and we hand each model's last layer on to tv_det as a
// decision request, one at a time. The zero-skip enable is taken at hop start.
module tv_sched_track (
    clk,
    rst_n,
    mel_frame_valid,
    mel_frame_hop,
    sched_frame_ack,
    sched_err_overrun,
    hop_start,
    hop_active,
    overrun,
    hop_end,
    completion,
    sched_hop_done,
    sched_hop_cycles,
    sched_eng_clk_en,
    reg_zero_skip,
    sched_zero_skip,
    model_select,
    stream,
    copy_busy,
    loop_layer_next,
    post_tile_done,
    post_layer_done,
    layers_done,
    sched_rd_wm_tiles,
    sched_rd_wm_all,
    loop_mb_layer_next,
    sched_mb_wm_tiles,
    sched_mb_wm_all,
    last_handed,
    model,
    n_classes,
    hop_count,
    warmup,
    sched_det_start,
    sched_det_model,
    sched_det_nclass,
    sched_det_hop,
    sched_det_warm,
    det_done
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  input wire clk;
  input wire rst_n;

  // Frames
  input wire mel_frame_valid;
  input wire [TV_HOP_W-1:0] mel_frame_hop;
  output reg sched_frame_ack;
  output reg sched_err_overrun;
  output wire hop_start;
  output reg hop_active;
  output wire overrun;

  // Hop end
  input wire hop_end;
  output wire completion;
  output reg sched_hop_done;
  output reg [31:0] sched_hop_cycles;
  output reg sched_eng_clk_en;

  // Skipping enable
  input wire reg_zero_skip;
  output reg sched_zero_skip;

  // Layer progress and read watermark
  input wire model_select;
  input wire stream;
  input wire copy_busy;
  input wire loop_layer_next;
  input wire post_tile_done;
  input wire post_layer_done;
  output reg [5:0] layers_done;
  output reg [TV_TILE_W-1:0] sched_rd_wm_tiles;
  output reg sched_rd_wm_all;
  input wire loop_mb_layer_next;
  output reg [TV_TILE_W-1:0] sched_mb_wm_tiles;
  output reg sched_mb_wm_all;

  // Decisions
  input wire last_handed;
  input wire model;
  input wire [4:0] n_classes;
  input wire [TV_WARMUP_W-1:0] hop_count;
  input wire [TV_WARMUP_W-1:0] warmup;
  output reg sched_det_start;
  output reg sched_det_model;
  output reg [TV_CLASS_W:0] sched_det_nclass;
  output reg [TV_HOP_W-1:0] sched_det_hop;
  output wire sched_det_warm;
  input wire det_done;

  // Frame handshake
  wire frame_seen = mel_frame_valid && !sched_frame_ack;

  assign hop_start = frame_seen && !hop_active;
  assign overrun   = frame_seen && hop_active;

  // Hop bookkeeping
  reg [TV_HOP_W-1:0] hop_number;
  reg [        31:0] cycle_count;
  reg [        31:0] decision_cycles;
  reg                decided;
  reg [         1:0] clock_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_frame_ack <= 1'b0;
      sched_err_overrun <= 1'b0;
      hop_active <= 1'b0;
      hop_number <= {TV_HOP_W{1'b0}};
      cycle_count <= 32'd0;
      decision_cycles <= 32'd0;
      decided <= 1'b0;
      sched_hop_done <= 1'b0;
      sched_hop_cycles <= 32'd0;
      clock_tail <= 2'd0;
      sched_eng_clk_en <= 1'b0;
      sched_zero_skip <= 1'b0;
    end else begin
      sched_frame_ack   <= frame_seen;
      sched_err_overrun <= overrun;

      if (hop_start) begin
        hop_active      <= 1'b1;
        hop_number      <= mel_frame_hop;
        cycle_count     <= 32'd0;
        decided         <= 1'b0;
        sched_zero_skip <= reg_zero_skip;
      end else begin
        if (completion) begin
          hop_active <= 1'b0;
        end
        cycle_count <= cycle_count + 1'b1;
      end

      // The hop is timed to its last decision, even if the engine drains later
      if (hop_active && det_done) begin
        decision_cycles <= cycle_count;
        decided <= 1'b1;
      end
      sched_hop_done <= completion;
      if (completion) begin
        sched_hop_cycles <= det_done ? cycle_count : (decided ? decision_cycles : cycle_count);
      end

      // The gate stays open a few cycles past the hop so tv_post's last pulses settle
      if (completion) begin
        clock_tail <= TV_SCHED_CLK_TAIL;
      end else if (clock_tail != 2'd0) begin
        clock_tail <= clock_tail - 1'b1;
      end
      sched_eng_clk_en <= hop_active || (clock_tail != 2'd0);
    end
  end

  // Read and builder watermarks
  // We register both pairs from the next counter values, so the watermark
  // of a new layer is in place in the cycle after its layer pulse, which for
  // tv_loop is when that layer's first read reaches its output. The builder
  // has its own count of begun layers and shares the drain side.
  reg [5:0] layers_issued;
  reg [5:0] layers_built;
  reg [TV_TILE_W-1:0] drain_tiles;
  wire [5:0] issued_next = model_select ? 6'd0 : layers_issued + {5'd0, loop_layer_next};
  wire [5:0] built_next = model_select ? 6'd0 : layers_built + {5'd0, loop_mb_layer_next};
  wire [5:0] done_next = model_select ? 6'd0 : layers_done + {5'd0, post_layer_done};
  wire tiles_full = drain_tiles == {TV_TILE_W{1'b1}};
  wire [TV_TILE_W-1:0] drain_next = post_layer_done ? {TV_TILE_W{1'b0}} :
      drain_tiles + {{(TV_TILE_W - 1) {1'b0}}, post_tile_done && !tiles_full};

  // Producer of the layer tv_loop issues
  wire producer_done = (issued_next == 6'd1) ? !copy_busy :
      ((issued_next != 6'd0) && (done_next >= issued_next - 1'b1));
  wire producer_draining = (issued_next >= 6'd2) && (done_next == issued_next - 6'd2);

  // Producer of the layer the mask builder works on
  wire built_producer_done = (built_next == 6'd1) ? !copy_busy :
      ((built_next != 6'd0) && (done_next >= built_next - 1'b1));
  wire built_producer_draining = (built_next >= 6'd2) && (done_next == built_next - 6'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_issued <= 6'd0;
      layers_built <= 6'd0;
      layers_done <= 6'd0;
      drain_tiles <= {TV_TILE_W{1'b0}};
      sched_rd_wm_all <= 1'b0;
      sched_rd_wm_tiles <= {TV_TILE_W{1'b0}};
      sched_mb_wm_all <= 1'b0;
      sched_mb_wm_tiles <= {TV_TILE_W{1'b0}};
    end else begin
      layers_issued <= issued_next;
      layers_built <= built_next;
      layers_done <= done_next;
      drain_tiles <= drain_next;
      sched_rd_wm_all <= producer_done;
      sched_rd_wm_tiles <= (!producer_done && producer_draining && !stream) ?
          drain_next : {TV_TILE_W{1'b0}};
      sched_mb_wm_all <= built_producer_done;
      sched_mb_wm_tiles <= (!built_producer_done && built_producer_draining && !stream) ?
          drain_next : {TV_TILE_W{1'b0}};
    end
  end

  // Detection hand-off
  reg  det_pending;
  reg  det_warm;
  reg  det_outstanding;
  wire det_idle = !det_outstanding || det_done;
  wire det_want = det_pending || last_handed;

  assign completion = hop_end && !det_pending && det_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_pending <= 1'b0;
      det_outstanding <= 1'b0;
      sched_det_start <= 1'b0;
      sched_det_model <= 1'b0;
      sched_det_nclass <= 5'd0;
      sched_det_hop <= {TV_HOP_W{1'b0}};
      det_warm <= 1'b0;
    end else begin
      sched_det_start <= det_want && det_idle;
      if (last_handed) begin
        sched_det_model <= model;
        sched_det_nclass <= n_classes;
        sched_det_hop <= hop_number;
        det_warm <= stream && (hop_count < warmup);
      end
      if (det_want && det_idle) begin
        det_pending <= 1'b0;
        det_outstanding <= 1'b1;
      end else begin
        if (last_handed) begin
          det_pending <= 1'b1;
        end
        if (det_done) begin
          det_outstanding <= 1'b0;
        end
      end
    end
  end

  assign sched_det_warm = det_warm;

endmodule
