// Logits from tv_post are captured as they arrive. Once tv_sched has asked for
// the decision, we run a fixed-point softmax, smooth each class over the last
// N hops and step the per-class hysteresis and refractory state in class
// order. A class that turns on pushes an event into the 16-entry FIFO. A
// warm-up decision runs the same passes with every state write held off.
module tv_det (
    clk,
    rst_n,
    reg_det_cfg,
    sched_det_start,
    sched_det_model,
    sched_det_nclass,
    sched_det_hop,
    sched_det_clear,
    sched_det_warm,
    post_logit_valid,
    post_logit_class,
    post_logit_value,
    post_logit_last,
    det_busy,
    det_done,
    reg_thresh_valid,
    reg_thresh_model,
    reg_thresh_class,
    reg_thresh_on,
    reg_thresh_off,
    reg_thresh_refr,
    reg_evt_pop,
    det_evt_push,
    det_err_ovf,
    det_evt_count,
    det_evt_hop,
    det_evt_model,
    det_evt_class,
    det_evt_score
);

  `include "tv_defs.vh"
  `include "tv_det_defs.vh"

  input wire clk;
  input wire rst_n;

  // DET_CFG bits 31:8 are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] reg_det_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sched_det_start;
  input wire sched_det_model;
  input wire [TV_CLASS_W:0] sched_det_nclass;
  input wire [TV_HOP_W-1:0] sched_det_hop;
  input wire [TV_MODELS-1:0] sched_det_clear;
  input wire sched_det_warm;
  input wire post_logit_valid;
  input wire [TV_CLASS_W-1:0] post_logit_class;
  input wire [TV_ACT_W-1:0] post_logit_value;
  input wire post_logit_last;
  output wire det_busy;
  output reg det_done;
  input wire reg_thresh_valid;
  input wire reg_thresh_model;
  input wire [TV_CLASS_W-1:0] reg_thresh_class;
  input wire [TV_SCORE_W-1:0] reg_thresh_on;
  input wire [TV_SCORE_W-1:0] reg_thresh_off;
  input wire [TV_REFR_W-1:0] reg_thresh_refr;
  input wire reg_evt_pop;
  output wire det_evt_push;
  output wire det_err_ovf;
  output wire [TV_EVENT_COUNT_W-1:0] det_evt_count;
  output wire [TV_HOP_W-1:0] det_evt_hop;
  output wire det_evt_model;
  output wire [TV_CLASS_W-1:0] det_evt_class;
  output wire [TV_SCORE_W-1:0] det_evt_score;

  localparam integer STATES = TV_MODELS * TV_MAX_CLASSES;
  localparam integer SMOOTH_W = 5;

  // Logit capture
  reg  [TV_MAX_CLASSES*TV_ACT_W-1:0] logit_reg;
  reg  [               TV_ACT_W-1:0] logit_max;
  reg                                logit_open;
  reg                                logits_ready;

  wire                               decision_go;
  wire                               new_is_larger = $signed(post_logit_value) > $signed(logit_max);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logit_reg <= {(TV_MAX_CLASSES * TV_ACT_W) {1'b0}};
      logit_max <= {TV_ACT_W{1'b0}};
      logit_open <= 1'b0;
      logits_ready <= 1'b0;
    end else begin
      if (post_logit_valid) begin
        logit_reg[post_logit_class*TV_ACT_W+:TV_ACT_W] <= post_logit_value;
        if (!logit_open || new_is_larger) begin
          logit_max <= post_logit_value;
        end
        logit_open <= !post_logit_last;
      end
      if (post_logit_valid && post_logit_last) begin
        logits_ready <= 1'b1;
      end else if (decision_go) begin
        logits_ready <= 1'b0;
      end
    end
  end

  // Start request and decision launch
  reg                start_pending;
  reg                start_model;
  reg                start_warm;
  reg [TV_CLASS_W:0] start_nclass;
  reg [TV_HOP_W-1:0] start_hop;
  reg                running;
  reg                dec_model;
  reg                dec_warm;
  reg [TV_HOP_W-1:0] dec_hop;
  reg [SMOOTH_W-1:0] dec_depth;
  reg [SMOOTH_W-1:0] hist_count    [0:TV_MODELS-1];

  reg                finish_s1;

  assign decision_go = start_pending && logits_ready && !running;
  wire [3:0] cfg_field = start_model ? reg_det_cfg[7:4] : reg_det_cfg[3:0];
  wire [SMOOTH_W-1:0] smooth_n = {1'b0, cfg_field} + 1'b1;
  wire [SMOOTH_W-1:0] count_now = hist_count[start_model];
  wire [  SMOOTH_W-1:0] count_next = (count_now == TV_SMOOTH_MAX[SMOOTH_W-1:0]) ?
      count_now : count_now + 1'b1;
  wire decision_end;

  assign det_busy = start_pending || running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
      start_model <= 1'b0;
      start_warm <= 1'b0;
      start_nclass <= {(TV_CLASS_W + 1) {1'b0}};
      start_hop <= {TV_HOP_W{1'b0}};
      running <= 1'b0;
      dec_model <= 1'b0;
      dec_warm <= 1'b0;
      dec_hop <= {TV_HOP_W{1'b0}};
      dec_depth <= {SMOOTH_W{1'b0}};
      finish_s1 <= 1'b0;
      det_done <= 1'b0;
    end else begin
      if (sched_det_start) begin
        start_pending <= 1'b1;
        start_model <= sched_det_model;
        start_warm <= sched_det_warm;
        start_nclass <= sched_det_nclass;
        start_hop <= sched_det_hop;
      end else if (decision_go) begin
        start_pending <= 1'b0;
      end

      if (decision_go) begin
        running   <= 1'b1;
        dec_model <= start_model;
        dec_warm  <= start_warm;
        dec_hop   <= start_hop;
        dec_depth <= (count_next < smooth_n) ? count_next : smooth_n;
      end else if (det_done) begin
        running <= 1'b0;
      end

      // Done lines up with the FIFO update of the last class
      finish_s1 <= decision_end;
      det_done  <= finish_s1;
    end
  end

  // History counts
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        hist_count[m] <= {SMOOTH_W{1'b0}};
      end
    end else begin
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        if (sched_det_clear[m]) begin
          hist_count[m] <= {SMOOTH_W{1'b0}};
        end else if (decision_go && !start_warm && (start_model == m[0])) begin
          hist_count[m] <= count_next;
        end
      end
    end
  end

  // Softmax and smoothing
  wire                  post_valid;
  wire [TV_CLASS_W-1:0] post_class;
  wire [TV_SCORE_W-1:0] post_value;
  wire                  post_last;
  wire                  score_valid;
  wire [TV_CLASS_W-1:0] score_class;
  wire [TV_SCORE_W-1:0] score;
  wire                  score_last;

  tv_det_softmax u_softmax (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (decision_go),
      .logits    (logit_reg),
      .logit_max (logit_max),
      .nclass    (start_nclass),
      .post_valid(post_valid),
      .post_class(post_class),
      .post_value(post_value),
      .post_last (post_last)
  );

  tv_det_smooth u_smooth (
      .clk      (clk),
      .rst_n    (rst_n),
      .model    (dec_model),
      .hold     (dec_warm),
      .depth    (dec_depth),
      .in_valid (post_valid),
      .in_class (post_class),
      .in_value (post_value),
      .in_last  (post_last),
      .out_valid(score_valid),
      .out_class(score_class),
      .out_score(score),
      .out_last (score_last)
  );

  // Thresholds
  reg [TV_SCORE_W-1:0] thresh_on[0:STATES-1];
  reg [TV_SCORE_W-1:0] thresh_off[0:STATES-1];
  reg [TV_REFR_W-1:0] thresh_refr[0:STATES-1];
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < STATES; t = t + 1) begin
        thresh_on[t]   <= TV_DET_ON_RESET;
        thresh_off[t]  <= TV_DET_OFF_RESET;
        thresh_refr[t] <= TV_DET_REFR_RESET;
      end
    end else if (reg_thresh_valid) begin
      thresh_on[{reg_thresh_model, reg_thresh_class}]   <= reg_thresh_on;
      thresh_off[{reg_thresh_model, reg_thresh_class}]  <= reg_thresh_off;
      thresh_refr[{reg_thresh_model, reg_thresh_class}] <= reg_thresh_refr;
    end
  end

  // Hysteresis and refractory
  reg [STATES-1:0] class_on;
  reg [TV_REFR_W-1:0] refr_count[0:STATES-1];
  reg evt_push;
  reg [TV_DET_EVT_W-1:0] evt_data;
  integer s;

  wire [4:0] state_index = {dec_model, score_class};
  wire [TV_REFR_W-1:0] refr_now = refr_count[state_index];
  wire below_off = score < thresh_off[state_index];
  wire reach_on = score >= thresh_on[state_index];
  wire in_refractory = (refr_now != {TV_REFR_W{1'b0}});
  wire step_valid = score_valid && !dec_warm;
  wire turn_on = step_valid && !in_refractory && !class_on[state_index] && reach_on;

  assign decision_end = score_valid && score_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_on <= {STATES{1'b0}};
      for (s = 0; s < STATES; s = s + 1) begin
        refr_count[s] <= {TV_REFR_W{1'b0}};
      end
      evt_push <= 1'b0;
      evt_data <= {TV_DET_EVT_W{1'b0}};
    end else begin
      evt_push <= turn_on;
      if (turn_on) begin
        evt_data <= {dec_hop, dec_model, score_class, score};
      end

      if (step_valid) begin
        if (in_refractory) begin
          refr_count[state_index] <= refr_now - 1'b1;
          if (below_off) begin
            class_on[state_index] <= 1'b0;
          end
        end else if (turn_on) begin
          class_on[state_index]   <= 1'b1;
          refr_count[state_index] <= thresh_refr[state_index];
        end else if (class_on[state_index] && below_off) begin
          class_on[state_index] <= 1'b0;
        end
      end

      // Clear of a model wins over a decision step of the same model
      for (s = 0; s < STATES; s = s + 1) begin
        if (sched_det_clear[s>>TV_CLASS_W]) begin
          class_on[s]   <= 1'b0;
          refr_count[s] <= {TV_REFR_W{1'b0}};
        end
      end
    end
  end

  // Event FIFO
  wire [TV_DET_EVT_W-1:0] head;

  tv_det_fifo u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (evt_push),
      .push_data(evt_data),
      .pop      (reg_evt_pop),
      .stored   (det_evt_push),
      .dropped  (det_err_ovf),
      .count    (det_evt_count),
      .head     (head)
  );

  assign det_evt_hop   = head[44:13];
  assign det_evt_model = head[12];
  assign det_evt_class = head[11:8];
  assign det_evt_score = head[7:0];

endmodule
