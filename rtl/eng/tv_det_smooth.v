// Moving average of the posteriors over the last k hops. Each model and class
// owns one history row of 16 posteriors in a small RAM. The row goes back
// shifted by one byte with the new posterior in front, and its newest k bytes
// are summed and scaled by a reciprocal table to the exact floor of the mean.
// The row mask and the reciprocal of depth are registered, so the sum and the
// scale start from flops: depth is set when a decision starts and holds while
// its posteriors pass, which the softmax makes many cycles later. With hold
// set the rows are read and scored but not written back.
module tv_det_smooth (
    clk,
    rst_n,
    model,
    hold,
    depth,
    in_valid,
    in_class,
    in_value,
    in_last,
    out_valid,
    out_class,
    out_score,
    out_last
);

  `include "tv_defs.vh"
  `include "tv_det_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire model;
  input wire hold;
  input wire [4:0] depth;
  input wire in_valid;
  input wire [3:0] in_class;
  input wire [7:0] in_value;
  input wire in_last;
  output reg out_valid;
  output reg [3:0] out_class;
  output reg [7:0] out_score;
  output reg out_last;

  // Row read
  reg read_valid_h1;
  reg read_last_h1;
  reg [TV_CLASS_W-1:0] read_class_h1;
  reg [TV_SCORE_W-1:0] read_value_h1;
  wire [TV_DET_ROW_W-1:0] row_data;

  // Row registered, then updated and summed
  reg row_valid_h2;
  reg row_last_h2;
  reg [TV_CLASS_W-1:0] row_class_h2;
  reg [TV_SCORE_W-1:0] row_value_h2;
  // The oldest posterior drops out of the row
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TV_DET_ROW_W-1:0] row_h2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg sum_valid_h3;
  reg sum_last_h3;
  reg [TV_CLASS_W-1:0] sum_class_h3;
  reg [TV_DET_SMOOTH_SUM_W-1:0] sum_h3;
  reg scale_valid_h4;
  reg scale_last_h4;
  reg [TV_CLASS_W-1:0] scale_class_h4;
  // The mean never exceeds 255, so only bits 23:16 of the scaled sum matter
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TV_DET_SMOOTH_SUM_W+TV_DET_AVG_W-1:0] scale_h4;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TV_DET_ROW_W-1:0] row_next = {row_h2[TV_DET_ROW_W-TV_SCORE_W-1:0], row_value_h2};
  wire [TV_DET_AVG_W-1:0] avg_factor;
  reg [TV_SMOOTH_MAX-1:0] depth_mask;
  // Registered forms of depth
  reg [TV_SMOOTH_MAX-1:0] depth_mask_q;
  reg [TV_DET_AVG_W-1:0] avg_factor_q;
  reg [TV_DET_SMOOTH_SUM_W-1:0] masked_sum;
  integer i;

  tv_ram_1r1w #(
      .WIDTH (TV_DET_ROW_W),
      .DEPTH (TV_DET_ROWS),
      .ADDR_W(TV_DET_ROW_ADDR_W)
  ) u_history (
      .clk    (clk),
      .rd_en  (in_valid),
      .rd_addr({model, in_class}),
      .rd_data(row_data),
      .wr_en  (row_valid_h2 && !hold),
      .wr_addr({model, row_class_h2}),
      .wr_data(row_next)
  );

  tv_det_avg_rom u_avg_rom (
      .addr(depth[3:0] - 4'd1),
      .data(avg_factor)
  );

  // One mask bit for each of the newest depth bytes
  always @(*) begin
    for (i = 0; i < TV_SMOOTH_MAX; i = i + 1) begin
      depth_mask[i] = (i < depth);
    end
  end

  // Sum of the newest depth bytes
  always @(*) begin
    masked_sum = {TV_DET_SMOOTH_SUM_W{1'b0}};
    for (i = 0; i < TV_SMOOTH_MAX; i = i + 1) begin
      if (depth_mask_q[i]) begin
        masked_sum = masked_sum + {4'd0, row_next[i*TV_SCORE_W+:TV_SCORE_W]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_mask_q <= {TV_SMOOTH_MAX{1'b0}};
      avg_factor_q <= {TV_DET_AVG_W{1'b0}};
      read_valid_h1 <= 1'b0;
      read_last_h1 <= 1'b0;
      read_class_h1 <= {TV_CLASS_W{1'b0}};
      read_value_h1 <= {TV_SCORE_W{1'b0}};
      row_valid_h2 <= 1'b0;
      row_last_h2 <= 1'b0;
      row_class_h2 <= {TV_CLASS_W{1'b0}};
      row_value_h2 <= {TV_SCORE_W{1'b0}};
      row_h2 <= {TV_DET_ROW_W{1'b0}};
      sum_valid_h3 <= 1'b0;
      sum_last_h3 <= 1'b0;
      sum_class_h3 <= {TV_CLASS_W{1'b0}};
      sum_h3 <= {TV_DET_SMOOTH_SUM_W{1'b0}};
      scale_valid_h4 <= 1'b0;
      scale_last_h4 <= 1'b0;
      scale_class_h4 <= {TV_CLASS_W{1'b0}};
      scale_h4 <= {(TV_DET_SMOOTH_SUM_W + TV_DET_AVG_W) {1'b0}};
      out_valid <= 1'b0;
      out_class <= {TV_CLASS_W{1'b0}};
      out_score <= {TV_SCORE_W{1'b0}};
      out_last <= 1'b0;
    end else begin
      depth_mask_q <= depth_mask;
      avg_factor_q <= avg_factor;

      read_valid_h1 <= in_valid;
      read_last_h1 <= in_last;
      read_class_h1 <= in_class;
      read_value_h1 <= in_value;

      row_valid_h2 <= read_valid_h1;
      row_last_h2 <= read_last_h1;
      row_class_h2 <= read_class_h1;
      row_value_h2 <= read_value_h1;
      row_h2 <= row_data;

      sum_valid_h3 <= row_valid_h2;
      sum_last_h3 <= row_last_h2;
      sum_class_h3 <= row_class_h2;
      sum_h3 <= masked_sum;

      scale_valid_h4 <= sum_valid_h3;
      scale_last_h4 <= sum_last_h3;
      scale_class_h4 <= sum_class_h3;
      scale_h4 <= sum_h3 * avg_factor_q;

      out_valid <= scale_valid_h4;
      out_last <= scale_last_h4;
      out_class <= scale_class_h4;
      out_score <= scale_h4[16+:TV_SCORE_W];
    end
  end

endmodule
