// GRU pass order and unit jobs of tv_post.
// We count the five banks of a GRU step by their markers and cut each gate
// bank into jobs of four units. Those jobs, and the four-lane jobs of FC and
// TPOOL groups, wait one cycle before the requantizer, because its unit lanes
// load their biases from the records a cycle ahead, as the shared lanes do
// from the bias lookahead. The last marker of a step waits until the gate
// stage has written the h' word.
module tv_post_gate_job (
    clk,
    rst_n,
    cur_gru,
    cur_out_ch,
    cur_base,
    cur_in_buf,
    is_real,
    is_mark,
    quad_real,
    quad_count,
    issue,
    mark_done,
    sub,
    head_acc,
    gate_rec_bias,
    gate_rec_mult,
    gate_rec_shift,
    gate_wr_valid,
    job_acc,
    job_bias_next,
    job_mult,
    job_shift,
    job_ctl,
    gru_pass,
    gru_real,
    gru_state,
    gru_gate,
    gru_end,
    gate_last,
    gate_count,
    gate_hold,
    gate_job_s0,
    requant_valid,
    requant_acc,
    requant_ctl,
    unit_bias_next,
    unit_mult,
    unit_shift
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  parameter integer LANES = TV_POST_LANES;

  localparam integer UNITS = TV_POST_GATE_UNITS;
  localparam integer PART_W = LANES * TV_ACC_W;
  localparam integer BANK_W = TV_LANES * TV_ACC_W;
  localparam integer GATE_ACC_W = UNITS * TV_ACC_W;

  input wire clk;
  input wire rst_n;

  // Layer and dispatcher
  input wire cur_gru;
  input wire [TV_CH_W-1:0] cur_out_ch;
  input wire [TV_ACT_ADDR_W-1:0] cur_base;
  input wire cur_in_buf;
  input wire is_real;
  input wire is_mark;
  input wire quad_real;
  input wire [TV_POST_GATE_COUNT_W-1:0] quad_count;
  input wire issue;
  input wire mark_done;
  input wire [5:0] sub;
  input wire [BANK_W-1:0] head_acc;

  // Unit records and the h' write
  input wire [UNITS*TV_BIAS_W-1:0] gate_rec_bias;
  input wire [UNITS*TV_MULT_W-1:0] gate_rec_mult;
  input wire [UNITS*TV_SHIFT_W-1:0] gate_rec_shift;
  input wire gate_wr_valid;

  // Job of every other layer kind
  input wire [PART_W-1:0] job_acc;
  input wire [TV_BIAS_W-1:0] job_bias_next;
  input wire [TV_MULT_W-1:0] job_mult;
  input wire [TV_SHIFT_W-1:0] job_shift;
  input wire [TV_POST_CTL_W-1:0] job_ctl;

  // Pass state
  output reg [TV_GRU_PASS_W-1:0] gru_pass;
  output wire gru_real;
  output wire gru_state;
  output wire gru_gate;
  output wire gru_end;
  output wire gate_last;
  output wire [TV_POST_GATE_COUNT_W-1:0] gate_count;
  output wire gate_hold;
  output reg gate_job_s0;

  // Requantizer operands
  output wire requant_valid;
  output reg [PART_W-1:0] requant_acc;
  output wire [TV_POST_CTL_W-1:0] requant_ctl;
  output wire [UNITS*TV_BIAS_W-1:0] unit_bias_next;
  output wire [UNITS*TV_MULT_W-1:0] unit_mult;
  output wire [UNITS*TV_SHIFT_W-1:0] unit_shift;

  reg gate_word_pending;
  wire [TV_CH_W-1:0] gate_left = cur_out_ch - {{(TV_CH_W - 6) {1'b0}}, sub};
  wire [TV_POST_GATE_COUNT_W-1:0] gru_count = gate_last ? gate_left[TV_POST_GATE_COUNT_W-1:0] :
      UNITS[TV_POST_GATE_COUNT_W-1:0];
  wire unit_real = gru_real || quad_real;

  assign gru_real = cur_gru && is_real;
  assign gru_state = gru_real && (gru_pass == TV_GRU_PASS_STATE);
  assign gru_gate = gru_real && (gru_pass != TV_GRU_PASS_STATE);
  assign gru_end = (gru_pass == TV_GRU_PASS_NX);
  assign gate_last = (gate_left <= UNITS[TV_CH_W-1:0]);
  assign gate_count = cur_gru ? gru_count : quad_count;

  // Nothing but the next unit job may issue while one waits, and the last
  // marker of a GRU step also waits for the h' word
  assign gate_hold = (cur_gru && is_mark && (gate_job_s0 || (gru_end && gate_word_pending))) ||
      (!cur_gru && gate_job_s0 && !quad_real);

  wire gate_issue = issue && (gru_gate || quad_real);
  wire gate_write = issue && gru_gate && gate_last && gru_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gru_pass          <= TV_GRU_PASS_STATE;
      gate_job_s0       <= 1'b0;
      gate_word_pending <= 1'b0;
    end else begin
      gate_job_s0 <= gate_issue;
      if (mark_done && cur_gru) begin
        gru_pass <= gru_end ? TV_GRU_PASS_STATE : gru_pass + 1'b1;
      end
      if (gate_write) begin
        gate_word_pending <= 1'b1;
      end else if (gate_wr_valid) begin
        gate_word_pending <= 1'b0;
      end
    end
  end

  // Gate job control: a marker-kind job that only the gate stage reads
  wire [TV_POST_CTL_W-1:0] gate_ctl;

  assign gate_ctl[TV_POST_CTL_KIND+:2] = TV_POST_JOB_MARK;
  assign gate_ctl[TV_POST_CTL_POS+:6] = sub;
  assign gate_ctl[TV_POST_CTL_ADDR-1:TV_POST_CTL_ZERO] = {(TV_POST_CTL_ADDR - TV_POST_CTL_ZERO) {1'b0}};
  assign gate_ctl[TV_POST_CTL_ADDR+:TV_ACT_ADDR_W] = cur_base;
  assign gate_ctl[TV_POST_CTL_BUF] = cur_in_buf;
  assign gate_ctl[TV_POST_CTL_GATE-1:TV_POST_CTL_LOGIT] = {(TV_POST_CTL_GATE - TV_POST_CTL_LOGIT) {1'b0}};
  assign gate_ctl[TV_POST_CTL_GATE] = 1'b1;
  assign gate_ctl[TV_POST_CTL_PASS+:TV_GRU_PASS_W] = gru_pass;
  assign gate_ctl[TV_POST_CTL_UNITS+:TV_POST_GATE_COUNT_W] = gate_count;
  assign gate_ctl[TV_POST_CTL_GATE_LAST] = gate_last;
  assign gate_ctl[TV_POST_CTL_QUAD] = 1'b0;

  // Waiting job
  reg [GATE_ACC_W-1:0] gate_acc_s0;
  reg [UNITS*TV_MULT_W-1:0] gate_mult_s0;
  reg [UNITS*TV_SHIFT_W-1:0] gate_shift_s0;
  reg [TV_POST_CTL_W-1:0] gate_ctl_s0;

  always @(posedge clk) begin
    if (gate_issue) begin
      gate_acc_s0   <= head_acc[sub[5:2]*GATE_ACC_W+:GATE_ACC_W];
      gate_mult_s0  <= gate_rec_mult;
      gate_shift_s0 <= gate_rec_shift;
      gate_ctl_s0   <= quad_real ? job_ctl : gate_ctl;
    end
  end

  // Requantizer operands. The unit lanes take the unit records for a unit
  // job and the shared record otherwise. No other job can meet a waiting
  // unit job, since every other job holds off while one waits.
  always @(*) begin
    requant_acc = job_acc;
    if (gate_job_s0) begin
      requant_acc = {PART_W{1'b0}};
      requant_acc[0+:GATE_ACC_W] = gate_acc_s0;
    end
  end

  assign requant_valid = (issue && !unit_real) || gate_job_s0;
  assign requant_ctl = gate_job_s0 ? gate_ctl_s0 : job_ctl;
  assign unit_bias_next = unit_real ? gate_rec_bias : {UNITS{job_bias_next}};
  assign unit_mult = gate_job_s0 ? gate_mult_s0 : {UNITS{job_mult}};
  assign unit_shift = gate_job_s0 ? gate_shift_s0 : {UNITS{job_shift}};

endmodule
