// Fixed-point softmax for one decision. We look up exp(-d/8) for every class
// and sum the terms, one class per cycle, then form 1/S from a seed table and
// one Newton step. A second pass over the stored terms streams out the 8-bit
// posteriors in class order.
module tv_det_softmax (
    clk,
    rst_n,
    start,
    logits,
    logit_max,
    nclass,
    post_valid,
    post_class,
    post_value,
    post_last
);

  `include "tv_defs.vh"
  `include "tv_det_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [127:0] logits;
  input wire [7:0] logit_max;
  input wire [4:0] nclass;
  output reg post_valid;
  output reg [3:0] post_class;
  output reg [7:0] post_value;
  output reg post_last;

  // Decision inputs
  reg [TV_MAX_CLASSES*TV_ACT_W-1:0] logit_hold;
  reg [TV_ACT_W-1:0] max_hold;
  reg [TV_CLASS_W-1:0] last_class;

  // Exponent pass
  reg exp_run;
  reg [TV_CLASS_W-1:0] exp_class;
  reg diff_valid_s1;
  reg diff_last_s1;
  reg [TV_CLASS_W-1:0] diff_class_s1;
  reg [7:0] diff_s1;
  reg term_valid_s2;
  reg term_last_s2;
  reg [TV_CLASS_W-1:0] term_class_s2;
  reg [TV_DET_EXP_W-1:0] term_s2;
  reg [TV_DET_EXP_W-1:0] term_mem[0:TV_MAX_CLASSES-1];
  reg [TV_DET_SUM_W-1:0] term_sum;
  reg sum_done;

  wire [TV_ACT_W-1:0] logit_pick = logit_hold[exp_class*TV_ACT_W+:TV_ACT_W];

  // The maximum is never below a logit, so the difference fits in 8 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                   TV_ACT_W:0] diff_wide =
      {max_hold[TV_ACT_W-1], max_hold} - {logit_pick[TV_ACT_W-1], logit_pick};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TV_DET_EXP_W-1:0] exp_value;

  tv_det_exp_rom u_exp_rom (
      .addr(diff_s1),
      .data(exp_value)
  );

  // Exponent pass sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_run <= 1'b0;
      exp_class <= {TV_CLASS_W{1'b0}};
      last_class <= {TV_CLASS_W{1'b0}};
      logit_hold <= {(TV_MAX_CLASSES * TV_ACT_W) {1'b0}};
      max_hold <= {TV_ACT_W{1'b0}};
    end else if (start) begin
      exp_run <= 1'b1;
      exp_class <= {TV_CLASS_W{1'b0}};
      last_class <= nclass[TV_CLASS_W] ? {TV_CLASS_W{1'b1}} : nclass[TV_CLASS_W-1:0] - 1'b1;
      logit_hold <= logits;
      max_hold <= logit_max;
    end else if (exp_run) begin
      exp_class <= exp_class + 1'b1;
      if (exp_class == last_class) begin
        exp_run <= 1'b0;
      end
    end
  end

  // Difference, table, sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_s1 <= 1'b0;
      diff_last_s1 <= 1'b0;
      diff_class_s1 <= {TV_CLASS_W{1'b0}};
      diff_s1 <= 8'd0;
      term_valid_s2 <= 1'b0;
      term_last_s2 <= 1'b0;
      term_class_s2 <= {TV_CLASS_W{1'b0}};
      term_s2 <= {TV_DET_EXP_W{1'b0}};
      term_sum <= {TV_DET_SUM_W{1'b0}};
      sum_done <= 1'b0;
    end else begin
      diff_valid_s1 <= exp_run;
      diff_last_s1 <= exp_run && (exp_class == last_class);
      diff_class_s1 <= exp_class;
      diff_s1 <= diff_wide[7:0];

      term_valid_s2 <= diff_valid_s1;
      term_last_s2 <= diff_last_s1;
      term_class_s2 <= diff_class_s1;
      term_s2 <= exp_value;

      sum_done <= term_valid_s2 && term_last_s2;
      if (term_valid_s2) begin
        if (term_class_s2 == {TV_CLASS_W{1'b0}}) begin
          term_sum <= {{(TV_DET_SUM_W - TV_DET_EXP_W) {1'b0}}, term_s2};
        end else begin
          term_sum <= term_sum + {{(TV_DET_SUM_W - TV_DET_EXP_W) {1'b0}}, term_s2};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (term_valid_s2) begin
      term_mem[term_class_s2] <= term_s2;
    end
  end

  // Reciprocal: normalize, seed, Newton step
  reg                                       norm_valid_r1;
  reg  [                  TV_DET_SUM_W-1:0] mant_r1;
  reg  [                               2:0] lead_r1;
  reg                                       seed_valid_r2;
  reg  [                  TV_DET_SUM_W-1:0] mant_r2;
  reg  [                TV_DET_RECIP_W-1:0] seed_r2;
  reg                                       prod_valid_r3;
  reg  [               TV_DET_NEWTON_W-1:0] newton_t_r3;
  reg                                       corr_valid_r4;
  reg  [               TV_DET_NEWTON_W-1:0] newton_e_r4;
  reg                                       recip_valid_r5;
  reg  [                TV_DET_RECIP_W-1:0] recip_r5;

  wire [                TV_DET_RECIP_W-1:0] seed_value;
  // Low product bits fall below the fixed-point formats and are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   TV_DET_SUM_W+TV_DET_RECIP_W-1:0] mant_times_seed = mant_r2 * seed_r2;
  wire [TV_DET_RECIP_W+TV_DET_NEWTON_W-1:0] seed_times_corr = seed_r2 * newton_e_r4;
  /* verilator lint_on UNUSEDSIGNAL */

  tv_det_recip_rom u_recip_rom (
      .addr(mant_r1[18:13]),
      .data(seed_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_r1 <= 1'b0;
      mant_r1 <= {TV_DET_SUM_W{1'b0}};
      lead_r1 <= 3'd0;
      seed_valid_r2 <= 1'b0;
      mant_r2 <= {TV_DET_SUM_W{1'b0}};
      seed_r2 <= {TV_DET_RECIP_W{1'b0}};
      prod_valid_r3 <= 1'b0;
      newton_t_r3 <= {TV_DET_NEWTON_W{1'b0}};
      corr_valid_r4 <= 1'b0;
      newton_e_r4 <= {TV_DET_NEWTON_W{1'b0}};
      recip_valid_r5 <= 1'b0;
      recip_r5 <= {TV_DET_RECIP_W{1'b0}};
    end else begin
      norm_valid_r1 <= sum_done;
      if (sum_done) begin
        // The sum lies in [2^15, 2^19], so five positions cover it
        if (term_sum[19]) begin
          mant_r1 <= term_sum;
          lead_r1 <= 3'd4;
        end else if (term_sum[18]) begin
          mant_r1 <= term_sum << 1;
          lead_r1 <= 3'd3;
        end else if (term_sum[17]) begin
          mant_r1 <= term_sum << 2;
          lead_r1 <= 3'd2;
        end else if (term_sum[16]) begin
          mant_r1 <= term_sum << 3;
          lead_r1 <= 3'd1;
        end else begin
          mant_r1 <= term_sum << 4;
          lead_r1 <= 3'd0;
        end
      end

      seed_valid_r2 <= norm_valid_r1;
      if (norm_valid_r1) begin
        mant_r2 <= mant_r1;
        seed_r2 <= seed_value;
      end

      prod_valid_r3 <= seed_valid_r2;
      if (seed_valid_r2) begin
        newton_t_r3 <= mant_times_seed[35:19];
      end

      corr_valid_r4 <= prod_valid_r3;
      if (prod_valid_r3) begin
        // 2^17 - T taken modulo 2^17, which is exact because T > 2^16
        newton_e_r4 <= {TV_DET_NEWTON_W{1'b0}} - newton_t_r3;
      end

      recip_valid_r5 <= corr_valid_r4;
      if (corr_valid_r4) begin
        recip_r5 <= seed_times_corr[31:16];
      end
    end
  end

  // Posterior pass
  reg                      post_run;
  reg  [   TV_CLASS_W-1:0] post_index;
  reg                      mul_valid_p1;
  reg                      mul_last_p1;
  reg  [   TV_CLASS_W-1:0] mul_class_p1;
  reg  [TV_DET_PROD_W-1:0] mul_p1;

  wire [TV_DET_PROD_W-1:0] term_times_recip = term_mem[post_index] * recip_r5;
  // Bits below the rounding point and the top bit (the sum stays below 2^32) are unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  TV_DET_PROD_W:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [              8:0] quotient;

  always @(*) begin
    rounded  = {1'b0, mul_p1} + ({{TV_DET_PROD_W{1'b0}}, 1'b1} << ({2'b00, lead_r1} + 5'd22));
    quotient = rounded[31:23] >> lead_r1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_run <= 1'b0;
      post_index <= {TV_CLASS_W{1'b0}};
      mul_valid_p1 <= 1'b0;
      mul_last_p1 <= 1'b0;
      mul_class_p1 <= {TV_CLASS_W{1'b0}};
      mul_p1 <= {TV_DET_PROD_W{1'b0}};
      post_valid <= 1'b0;
      post_class <= {TV_CLASS_W{1'b0}};
      post_value <= {TV_SCORE_W{1'b0}};
      post_last <= 1'b0;
    end else begin
      if (recip_valid_r5) begin
        post_run   <= 1'b1;
        post_index <= {TV_CLASS_W{1'b0}};
      end else if (post_run) begin
        post_index <= post_index + 1'b1;
        if (post_index == last_class) begin
          post_run <= 1'b0;
        end
      end

      mul_valid_p1 <= post_run;
      mul_last_p1 <= post_run && (post_index == last_class);
      mul_class_p1 <= post_index;
      mul_p1 <= term_times_recip;

      post_valid <= mul_valid_p1;
      post_last <= mul_last_p1;
      post_class <= mul_class_p1;
      post_value <= quotient[8] ? 8'd255 : quotient[7:0];
    end
  end

endmodule
