// GRU gate stage.
// We keep the step's state h from the state bank, r and z from the sigmoid
// table and the NH value b, one entry per unit. NX values then run through
// four unit pipelines, four units per cycle, and h' lands in the output word,
// which is written once the last unit is in. Bytes from H up stay 0 because
// the word is cleared when the state bank arrives.
module tv_post_gate (
    clk,
    rst_n,
    state_load,
    state_acc,
    out_valid,
    out_ctl,
    out_gate,
    gate_wr_valid,
    gate_wr_buf,
    gate_wr_word,
    gate_wr_data
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  localparam integer UNITS = TV_POST_GATE_UNITS;
  localparam integer SLOTS = TV_POST_GATE_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer BANK_W = TV_LANES * TV_ACC_W;
  localparam integer DEPTH = 6;

  input wire clk;
  input wire rst_n;

  // State bank, lane u holding h_u
  input wire state_load;
  input wire [BANK_W-1:0] state_acc;

  // Requantizer results; only gate jobs are taken
  input wire out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TV_POST_CTL_W-1:0] out_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [UNITS*TV_GATE_W-1:0] out_gate;

  // Word write of h'
  output reg gate_wr_valid;
  output reg gate_wr_buf;
  output reg [TV_ACT_ADDR_W-1:0] gate_wr_word;
  output reg [TV_WORD_W-1:0] gate_wr_data;

  // Job control, carried from g0 to g5
  reg [DEPTH-1:0] valid_g;
  reg [TV_GRU_PASS_W-1:0] pass_g[0:DEPTH-1];
  reg [SLOT_W-1:0] slot_g[0:DEPTH-1];
  reg [TV_POST_GATE_COUNT_W-1:0] count_g[0:DEPTH-1];
  reg last_g[0:DEPTH-1];
  reg [TV_ACT_ADDR_W-1:0] addr_g[0:DEPTH-1];
  reg buf_g[0:DEPTH-1];
  reg [UNITS*TV_GATE_W-1:0] value_g0;

  wire gate_in = out_valid && out_ctl[TV_POST_CTL_GATE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_g <= {DEPTH{1'b0}};
    end else begin
      valid_g <= {valid_g[DEPTH-2:0], gate_in};
    end
  end

  integer stage;
  always @(posedge clk) begin
    pass_g[0]  <= out_ctl[TV_POST_CTL_PASS+:TV_GRU_PASS_W];
    slot_g[0]  <= out_ctl[TV_POST_CTL_POS+2+:SLOT_W];
    count_g[0] <= out_ctl[TV_POST_CTL_UNITS+:TV_POST_GATE_COUNT_W];
    last_g[0]  <= out_ctl[TV_POST_CTL_GATE_LAST];
    addr_g[0]  <= out_ctl[TV_POST_CTL_ADDR+:TV_ACT_ADDR_W];
    buf_g[0]   <= out_ctl[TV_POST_CTL_BUF];
    value_g0   <= out_gate;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      pass_g[stage]  <= pass_g[stage-1];
      slot_g[stage]  <= slot_g[stage-1];
      count_g[stage] <= count_g[stage-1];
      last_g[stage]  <= last_g[stage-1];
      addr_g[stage]  <= addr_g[stage-1];
      buf_g[stage]   <= buf_g[stage-1];
    end
  end

  wire b_take = valid_g[0] && (pass_g[0] == TV_GRU_PASS_NH);
  wire r_take = valid_g[2] && (pass_g[2] == TV_GRU_PASS_R);
  wire z_take = valid_g[2] && (pass_g[2] == TV_GRU_PASS_Z);
  wire h_take = valid_g[5] && (pass_g[5] == TV_GRU_PASS_NX);

  // Unit state
  reg [TV_LANES*TV_ACT_W-1:0] h_state;
  reg [TV_LANES*TV_GATE_SIG_W-1:0] r_state;
  reg [TV_LANES*TV_GATE_SIG_W-1:0] z_state;
  reg [TV_LANES*TV_GATE_W-1:0] b_state;
  reg [TV_WORD_W-1:0] h_word;

  wire [UNITS*TV_GATE_SIG_W-1:0] sigmoid_g2;
  wire [UNITS*TV_ACT_W-1:0] h_next_g5;

  // Unit operands of an NX job, read from the state in g0
  reg [UNITS*TV_GATE_SIG_W-1:0] r_g1;
  reg [UNITS*TV_GATE_W-1:0] b_g1;
  reg [UNITS*TV_GATE_SIG_W-1:0] z_g1;
  reg [UNITS*TV_ACT_W-1:0] h_g1;

  always @(posedge clk) begin
    r_g1 <= r_state[slot_g[0]*UNITS*TV_GATE_SIG_W+:UNITS*TV_GATE_SIG_W];
    b_g1 <= b_state[slot_g[0]*UNITS*TV_GATE_W+:UNITS*TV_GATE_W];
    z_g1 <= z_state[slot_g[0]*UNITS*TV_GATE_SIG_W+:UNITS*TV_GATE_SIG_W];
    h_g1 <= h_state[slot_g[0]*UNITS*TV_ACT_W+:UNITS*TV_ACT_W];
  end

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      tv_post_gate_unit u_unit (
          .clk       (clk),
          .value_g0  (value_g0[unit*TV_GATE_W+:TV_GATE_W]),
          .r_g1      (r_g1[unit*TV_GATE_SIG_W+:TV_GATE_SIG_W]),
          .b_g1      (b_g1[unit*TV_GATE_W+:TV_GATE_W]),
          .z_g1      (z_g1[unit*TV_GATE_SIG_W+:TV_GATE_SIG_W]),
          .h_g1      (h_g1[unit*TV_ACT_W+:TV_ACT_W]),
          .sigmoid_g2(sigmoid_g2[unit*TV_GATE_SIG_W+:TV_GATE_SIG_W]),
          .h_next_g5 (h_next_g5[unit*TV_ACT_W+:TV_ACT_W])
      );
    end
  endgenerate

  // State writes, one slot of four units per job
  reg [TV_WORD_W-1:0] h_word_next;
  integer slot;
  integer k;

  always @(*) begin
    h_word_next = h_word;
    for (k = 0; k < UNITS; k = k + 1) begin
      if (k < count_g[5]) begin
        h_word_next[(slot_g[5]*UNITS+k)*TV_ACT_W+:TV_ACT_W] = h_next_g5[k*TV_ACT_W+:TV_ACT_W];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (k = 0; k < UNITS; k = k + 1) begin
        if (b_take && ({{(32 - SLOT_W) {1'b0}}, slot_g[0]} == slot) && (k < count_g[0])) begin
          b_state[(slot*UNITS+k)*TV_GATE_W+:TV_GATE_W] <= value_g0[k*TV_GATE_W+:TV_GATE_W];
        end
        if (r_take && ({{(32 - SLOT_W) {1'b0}}, slot_g[2]} == slot) && (k < count_g[2])) begin
          r_state[(slot*UNITS+k)*TV_GATE_SIG_W+:TV_GATE_SIG_W] <=
              sigmoid_g2[k*TV_GATE_SIG_W+:TV_GATE_SIG_W];
        end
        if (z_take && ({{(32 - SLOT_W) {1'b0}}, slot_g[2]} == slot) && (k < count_g[2])) begin
          z_state[(slot*UNITS+k)*TV_GATE_SIG_W+:TV_GATE_SIG_W] <=
              sigmoid_g2[k*TV_GATE_SIG_W+:TV_GATE_SIG_W];
        end
      end
    end
    if (state_load) begin
      for (k = 0; k < TV_LANES; k = k + 1) begin
        h_state[k*TV_ACT_W+:TV_ACT_W] <= state_acc[k*TV_ACC_W+:TV_ACT_W];
      end
      h_word <= {TV_WORD_W{1'b0}};
    end else if (h_take) begin
      h_word <= h_word_next;
    end
  end

  // h' word write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_wr_valid <= 1'b0;
    end else begin
      gate_wr_valid <= h_take && last_g[5];
    end
  end

  always @(posedge clk) begin
    if (h_take && last_g[5]) begin
      gate_wr_buf  <= buf_g[5];
      gate_wr_word <= addr_g[5];
      gate_wr_data <= h_word_next;
    end
  end

endmodule
