// Requantizer for LANES lanes that share one parameter record.
// Stage 1 adds the bias, stages 2 to 4 form the 25 x 32 product from four
// byte-wide partial products and fold in the rounding constant, and the
// arithmetic shift and clamp follow combinationally from stage 4.
// The first four lanes take their records from their own operand inputs, so
// a GRU gate job requantizes four units with four records in one pass. Those
// lanes also give the 12-bit GATE result.
module tv_post_requant (
    clk,
    rst_n,
    in_valid,
    in_acc,
    in_bias_next,
    in_mult,
    in_shift,
    in_unit_bias_next,
    in_unit_mult,
    in_unit_shift,
    in_clamp,
    in_relu6_max,
    in_ctl,
    out_valid,
    out_ctl,
    out_bytes,
    out_gate
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  parameter integer LANES = TV_POST_LANES;

  localparam integer GROUP_LANES = 4;
  localparam integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam integer UNITS = TV_POST_GATE_UNITS;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [LANES*TV_ACC_W-1:0] in_acc;
  input wire [23:0] in_bias_next;
  input wire [31:0] in_mult;
  input wire [5:0] in_shift;
  input wire [UNITS*TV_BIAS_W-1:0] in_unit_bias_next;
  input wire [UNITS*TV_MULT_W-1:0] in_unit_mult;
  input wire [UNITS*TV_SHIFT_W-1:0] in_unit_shift;
  input wire [1:0] in_clamp;
  input wire [7:0] in_relu6_max;
  input wire [TV_POST_CTL_W-1:0] in_ctl;
  output wire out_valid;
  output wire [TV_POST_CTL_W-1:0] out_ctl;
  output wire [LANES*8-1:0] out_bytes;
  output wire [UNITS*TV_GATE_W-1:0] out_gate;

  // Shared record pipeline
  reg [3:0] valid_s;
  reg [TV_POST_CTL_W-1:0] ctl_s1, ctl_s2, ctl_s3, ctl_s4;
  reg [TV_SHIFT_W-1:0] shift_s1, shift_s2, shift_s3;
  reg [1:0] clamp_s1, clamp_s2, clamp_s3;
  reg [TV_ACT_W-1:0] relu6_s1, relu6_s2, relu6_s3;
  reg [TV_POST_Q_W-1:0] round_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= 4'd0;
    end else begin
      valid_s <= {valid_s[2:0], in_valid};
    end
  end

  // Rounding constant 2^(shift-1), zero for shift 0 and for shifts that
  // round everything to zero
  wire [TV_POST_Q_W-1:0] round_const = ((shift_s2 == 6'd0) || (shift_s2 >= TV_POST_SHIFT_ZERO)) ?
      {TV_POST_Q_W{1'b0}} : ({{(TV_POST_Q_W - 1) {1'b0}}, 1'b1} << (shift_s2 - 6'd1));

  always @(posedge clk) begin
    ctl_s1   <= in_ctl;
    shift_s1 <= in_shift;
    clamp_s1 <= in_clamp;
    relu6_s1 <= in_relu6_max;
    ctl_s2   <= ctl_s1;
    shift_s2 <= shift_s1;
    clamp_s2 <= clamp_s1;
    relu6_s2 <= relu6_s1;
    ctl_s3   <= ctl_s2;
    shift_s3 <= shift_s2;
    clamp_s3 <= clamp_s2;
    relu6_s3 <= relu6_s2;
    round_s3 <= round_const;
    ctl_s4   <= ctl_s3;
  end

  // Operand copies
  // We keep one copy of the bias, the multiplier and the stage-4 shift, clamp
  // and ReLU6 limit per four lanes, so that every copy drives the same load as
  // the single copy of a four-lane layout run. Synthesis would merge the
  // identical flops back into one, so their process is marked keep. The bias
  // is added in stage 1, so its copy is loaded from in_bias_next, the bias of
  // the job that arrives in the next cycle.
  wire [GROUPS*TV_BIAS_W-1:0] group_bias_s0;
  wire [GROUPS*TV_MULT_W-1:0] group_mult_s1;
  wire [GROUPS*TV_SHIFT_W-1:0] group_shift_s4;
  wire [GROUPS*2-1:0] group_clamp_s4;
  wire [GROUPS*TV_ACT_W-1:0] group_relu6_s4;

  // Unit lanes keep every operand and the rounding constant per lane
  reg [TV_BIAS_W-1:0] unit_bias_s0[0:UNITS-1];
  reg [TV_MULT_W-1:0] unit_mult_s1[0:UNITS-1];
  reg [TV_SHIFT_W-1:0] unit_shift_s1[0:UNITS-1];
  reg [TV_SHIFT_W-1:0] unit_shift_s2[0:UNITS-1];
  reg [TV_SHIFT_W-1:0] unit_shift_s3[0:UNITS-1];
  reg [TV_SHIFT_W-1:0] unit_shift_s4[0:UNITS-1];
  reg [TV_POST_Q_W-1:0] unit_round_s3[0:UNITS-1];

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      wire [TV_SHIFT_W-1:0] unit_shift = unit_shift_s2[unit];
      wire [TV_POST_Q_W-1:0] round_const_s2 = ((unit_shift == 6'd0) ||
          (unit_shift >= TV_POST_SHIFT_ZERO)) ? {TV_POST_Q_W{1'b0}} :
          ({{(TV_POST_Q_W - 1) {1'b0}}, 1'b1} << (unit_shift - 6'd1));

      always @(posedge clk) begin
        unit_bias_s0[unit]  <= in_unit_bias_next[unit*TV_BIAS_W+:TV_BIAS_W];
        unit_mult_s1[unit]  <= in_unit_mult[unit*TV_MULT_W+:TV_MULT_W];
        unit_shift_s1[unit] <= in_unit_shift[unit*TV_SHIFT_W+:TV_SHIFT_W];
        unit_shift_s2[unit] <= unit_shift_s1[unit];
        unit_shift_s3[unit] <= unit_shift_s2[unit];
        unit_shift_s4[unit] <= unit_shift_s3[unit];
        unit_round_s3[unit] <= round_const_s2;
      end
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [1:0] clamp_s4;
      reg [TV_ACT_W-1:0] relu6_s4;

      (* keep *)
      always @(posedge clk) begin
        clamp_s4 <= clamp_s3;
        relu6_s4 <= relu6_s3;
      end

      assign group_clamp_s4[group*2+:2] = clamp_s4;
      assign group_relu6_s4[group*TV_ACT_W+:TV_ACT_W] = relu6_s4;

      // Group 0 holds the unit lanes, whose lane 0 stands for its copies
      if (group == 0) begin : g_units
        assign group_bias_s0[0+:TV_BIAS_W]   = unit_bias_s0[0];
        assign group_mult_s1[0+:TV_MULT_W]   = unit_mult_s1[0];
        assign group_shift_s4[0+:TV_SHIFT_W] = unit_shift_s4[0];
      end else begin : g_shared
        reg [ TV_BIAS_W-1:0] bias_s0;
        reg [ TV_MULT_W-1:0] mult_s1;
        reg [TV_SHIFT_W-1:0] shift_s4;

        (* keep *)
        always @(posedge clk) begin
          bias_s0  <= in_bias_next;
          mult_s1  <= in_mult;
          shift_s4 <= shift_s3;
        end

        assign group_bias_s0[group*TV_BIAS_W+:TV_BIAS_W] = bias_s0;
        assign group_mult_s1[group*TV_MULT_W+:TV_MULT_W] = mult_s1;
        assign group_shift_s4[group*TV_SHIFT_W+:TV_SHIFT_W] = shift_s4;
      end
    end
  endgenerate

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed [TV_POST_V_W-1:0] v_s1;
      reg signed [TV_POST_PP_W-1:0] pp_s2[0:3];
      reg signed [TV_POST_HALF_W-1:0] half_s3[0:1];
      reg signed [TV_POST_Q_W-1:0] q_s4;

      localparam [0:0] UNIT_LANE = (lane < UNITS) ? 1'b1 : 1'b0;
      localparam integer UNIT_SEL = (lane < UNITS) ? lane : 0;

      wire signed [TV_ACC_W-1:0] acc = in_acc[lane*TV_ACC_W+:TV_ACC_W];
      wire signed [TV_BIAS_W-1:0] bias = UNIT_LANE ? unit_bias_s0[UNIT_SEL] :
          group_bias_s0[(lane/GROUP_LANES)*TV_BIAS_W+:TV_BIAS_W];
      wire [TV_MULT_W-1:0] mult_s1 = UNIT_LANE ? unit_mult_s1[UNIT_SEL] :
          group_mult_s1[(lane/GROUP_LANES)*TV_MULT_W+:TV_MULT_W];
      wire [TV_SHIFT_W-1:0] shift_s4 = UNIT_LANE ? unit_shift_s4[UNIT_SEL] :
          group_shift_s4[(lane/GROUP_LANES)*TV_SHIFT_W+:TV_SHIFT_W];
      wire [TV_POST_Q_W-1:0] round_s3_lane = UNIT_LANE ? unit_round_s3[UNIT_SEL] : round_s3;
      wire [1:0] clamp_s4 = group_clamp_s4[(lane/GROUP_LANES)*2+:2];
      wire [TV_ACT_W-1:0] relu6_s4 = group_relu6_s4[(lane/GROUP_LANES)*TV_ACT_W+:TV_ACT_W];

      always @(posedge clk) begin
        v_s1 <= {acc[TV_ACC_W-1], acc} + {bias[TV_BIAS_W-1], bias};
      end

      integer k;
      always @(posedge clk) begin
        for (k = 0; k < 4; k = k + 1) begin
          pp_s2[k] <= v_s1 * $signed({1'b0, mult_s1[k*8+:8]});
        end
      end

      always @(posedge clk) begin
        half_s3[0] <= {{8{pp_s2[0][TV_POST_PP_W-1]}}, pp_s2[0]} + {pp_s2[1], 8'd0};
        half_s3[1] <= {{8{pp_s2[2][TV_POST_PP_W-1]}}, pp_s2[2]} + {pp_s2[3], 8'd0};
      end

      always @(posedge clk) begin
        q_s4 <= {{(TV_POST_Q_W - TV_POST_HALF_W) {half_s3[0][TV_POST_HALF_W-1]}}, half_s3[0]} +
            {half_s3[1][TV_POST_HALF_W-1], half_s3[1], 16'd0} + round_s3_lane;
      end

      // Shift and clamp
      wire signed [TV_POST_Q_W-1:0] arith_shifted = q_s4 >>> shift_s4;
      wire [TV_POST_Q_W-1:0] shifted = (shift_s4 >= TV_POST_SHIFT_ZERO) ? {TV_POST_Q_W{1'b0}} :
          arith_shifted;
      wire negative = shifted[TV_POST_Q_W-1];
      wire above_127 = !negative && (|shifted[TV_POST_Q_W-2:7]);
      wire above_255 = !negative && (|shifted[TV_POST_Q_W-2:8]);
      wire below_m128 = negative && !(&shifted[TV_POST_Q_W-2:7]);
      reg [7:0] result;

      always @(*) begin
        case (clamp_s4)
          TV_CLAMP_RELU: begin
            if (negative) result = 8'd0;
            else if (above_127) result = 8'd127;
            else result = shifted[7:0];
          end
          TV_CLAMP_RELU6: begin
            if (negative) result = 8'd0;
            else if (above_255 || (shifted[7:0] > relu6_s4)) result = relu6_s4;
            else result = shifted[7:0];
          end
          default: begin
            if (below_m128) result = 8'h80;
            else if (above_127) result = 8'h7f;
            else result = shifted[7:0];
          end
        endcase
      end

      assign out_bytes[lane*8+:8] = result;

      // GATE result of a unit lane
      if (lane < UNITS) begin : g_gate
        wire gate_below = negative && !(&shifted[TV_POST_Q_W-2:TV_GATE_W-1]);
        wire gate_above = !negative && (|shifted[TV_POST_Q_W-2:TV_GATE_W-1]);

        assign out_gate[lane*TV_GATE_W+:TV_GATE_W] = gate_below ? {1'b1, {(TV_GATE_W - 1) {1'b0}}} :
            (gate_above ? {1'b0, {(TV_GATE_W - 1) {1'b1}}} : shifted[TV_GATE_W-1:0]);
      end
    end
  endgenerate

  assign out_valid = valid_s[3];
  assign out_ctl   = ctl_s4;

endmodule
