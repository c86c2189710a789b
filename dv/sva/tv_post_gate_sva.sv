// Bound checker for the GRU path of tv_post: bank and pass order, gate jobs
// and the one h' word of each step
module tv_post_gate_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         col_out_valid,
    input logic         post_in_ready,
    input logic [  9:0] col_out_tile,
    input logic         stage_head,
    input logic         stage_tail,
    input logic         issue,
    input logic         is_real,
    input logic         is_mark,
    input logic         mark_done,
    input logic         cfg_retire,
    input logic         cur_gru,
    input logic [  8:0] cur_out_ch,
    input logic         cur_in_buf,
    input logic [  9:0] cur_base,
    input logic [  2:0] gru_pass,
    input logic         gate_issue,
    input logic         gate_job_s0,
    input logic         requant_valid,
    input logic         normal_job,
    input logic         state_load,
    input logic         gate_valid,
    input logic [  2:0] gate_pass,
    input logic         gate_last,
    input logic [  3:0] gate_slot,
    input logic [  2:0] gate_count,
    input logic         gate_wr_valid,
    input logic         gate_wr_buf,
    input logic [  9:0] gate_wr_word,
    input logic [511:0] gate_wr_data,
    input logic         post_wr_valid,
    input logic         post_wr_buf,
    input logic [  9:0] post_wr_word,
    input logic [511:0] post_wr_data,
    input logic         gate_spans,
    input logic         word_drop
);

  default clocking cb @(posedge clk);
  endclocking

  // The clock is gated, so a reset can come and go between two edges. We
  // hold the checks off for a few edges after any reset to drop attempts
  // that started before it.
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  localparam logic [2:0] STATE = 3'd0;
  localparam logic [2:0] R = 3'd1;
  localparam logic [2:0] Z = 3'd2;
  localparam logic [2:0] NX = 3'd4;

  // Pass carried in each bank's tile field
  logic [9:0] entry_tile[2];
  always_ff @(posedge clk) begin
    if (col_out_valid && post_in_ready) entry_tile[stage_tail] <= col_out_tile;
  end

  a_gru_bank_pass :
  assert property (issue && is_real && cur_gru |-> entry_tile[stage_head] == {7'd0, gru_pass});

  // Gate stage input: state, then R, Z, NH and NX, each pass whole before
  // the next, and one h' word per state bank
  logic step_open;
  logic [2:0] seen_pass;
  logic pass_done;
  int unsigned layer_words;
  int unsigned layer_states;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_open    <= 1'b0;
      seen_pass    <= STATE;
      pass_done    <= 1'b0;
      layer_words  <= 0;
      layer_states <= 0;
    end else begin
      if (state_load) begin
        step_open <= 1'b1;
        seen_pass <= STATE;
        pass_done <= 1'b1;
      end
      if (gate_valid) begin
        seen_pass <= gate_pass;
        pass_done <= gate_last;
      end
      if (gate_wr_valid) step_open <= 1'b0;
      if (cfg_retire) begin
        layer_words  <= 0;
        layer_states <= 0;
      end else begin
        layer_words  <= layer_words + (gate_wr_valid ? 1 : 0);
        layer_states <= layer_states + (state_load ? 1 : 0);
      end
    end
  end

  a_state_opens_step :
  assert property (state_load |-> !step_open);
  a_gate_in_step :
  assert property (gate_valid |-> step_open && gate_pass != STATE && gate_pass <= NX);
  a_gate_pass_next :
  assert property (gate_valid && gate_pass != seen_pass |-> pass_done &&
      gate_pass == seen_pass + 3'd1);
  a_gate_pass_whole :
  assert property (gate_valid && gate_pass == seen_pass |-> !pass_done);
  a_word_after_nx :
  assert property (gate_wr_valid |-> step_open && seen_pass == NX && pass_done);

  // Every gate pass covers units 0 to H - 1 in order, four per job
  logic [6:0] next_unit;
  wire [6:0] job_unit = (gate_pass != seen_pass) ? 7'd0 : next_unit;
  wire [6:0] job_left = 7'(cur_out_ch) - job_unit;
  wire [2:0] job_count = (job_left >= 7'd4) ? 3'd4 : job_left[2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_unit <= '0;
    else if (state_load) next_unit <= '0;
    else if (gate_valid) next_unit <= job_unit + 7'(gate_count);
  end

  a_gate_units :
  assert property (gate_valid |-> {gate_slot, 2'b00} == job_unit[5:0] && gate_count == job_count &&
      gate_last == (job_unit + 7'(gate_count) == 7'(cur_out_ch)));

  // NX reads r and z from the stores, so no R or Z job may be in the two
  // stages ahead of it
  wire rz_valid = gate_valid && (gate_pass == R || gate_pass == Z);

  a_nx_after_stores :
  assert property (gate_valid && gate_pass == NX |-> !$past(rz_valid, 1) && !$past(rz_valid, 2));

  // The word leaves 6 cycles after the last NX job and only then, and goes
  // out on the write port in the next cycle
  wire nx_last = gate_valid && gate_pass == NX && gate_last;

  a_word_due :
  assert property (nx_last |-> ##6 gate_wr_valid);
  a_word_only_due :
  assert property (gate_wr_valid |-> $past(nx_last, 6));
  a_word_out :
  assert property (gate_wr_valid |=> post_wr_valid && post_wr_buf == $past(gate_wr_buf) &&
      post_wr_word == $past(gate_wr_word) && post_wr_data == $past(gate_wr_data));

  // One step per GRU layer run, and its word before the layer's end
  a_layer_one_step :
  assert property (cfg_retire && cur_gru |-> layer_states == 1 && layer_words == 1 &&
      !step_open);
  a_no_word_elsewhere :
  assert property (gate_wr_valid |-> cur_gru);

  // The word goes to the new slot in the GRU's own buffer, with h' in
  // -127 to 127 and every byte from H up 0
  logic tail_clear;
  logic range_ok;
  always_comb begin
    tail_clear = 1'b1;
    range_ok   = 1'b1;
    for (int b = 0; b < 64; b++) begin
      if (b >= int'(cur_out_ch) && gate_wr_data[8*b+:8] != 8'd0) tail_clear = 1'b0;
      if (b < int'(cur_out_ch) && gate_wr_data[8*b+:8] == 8'h80) range_ok = 1'b0;
    end
  end

  a_word_place :
  assert property (gate_wr_valid |-> gate_wr_word == cur_base && gate_wr_buf == cur_in_buf);
  a_word_tail :
  assert property (gate_wr_valid |-> tail_clear && range_ok);

  // A unit job (a gate job or a four-lane group job) waits one cycle for the
  // requantizer, and nothing else may enter it then
  a_gate_job_alone :
  assert property (gate_job_s0 |-> !normal_job);
  a_requant_valid :
  assert property (requant_valid == (gate_job_s0 || normal_job));
  a_marker_waits :
  assert property (issue && is_mark && cur_gru |-> !gate_job_s0);
  a_gru_pass_end :
  assert property (mark_done && cur_gru && gru_pass == NX |-> layer_words == 1 || gate_wr_valid);

  c_gru_step :
  cover property (gate_wr_valid);
  c_gate_window_spans :
  cover property (gate_issue && gate_spans);
  c_gate_word_drop :
  cover property (word_drop);

endmodule

bind tv_post tv_post_gate_sva u_tv_post_gate_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .col_out_valid(col_out_valid),
    .post_in_ready(post_in_ready),
    .col_out_tile (col_out_tile),
    .stage_head   (stage_head),
    .stage_tail   (stage_tail),
    .issue        (issue),
    .is_real      (is_real),
    .is_mark      (is_mark),
    .mark_done    (mark_done),
    .cfg_retire   (cfg_retire),
    .cur_gru      (cur_gru),
    .cur_out_ch   (cur_out_ch),
    .cur_in_buf   (cur_in_buf),
    .cur_base     (cur_base),
    .gru_pass     (gru_pass),
    .gate_issue   (issue && gru_gate),
    .gate_job_s0  (gate_job_s0),
    .requant_valid(requant_valid),
    .normal_job   (issue && !gru_real && !quad_real),
    .state_load   (u_gate.state_load),
    .gate_valid   (u_gate.valid_g[0]),
    .gate_pass    (u_gate.pass_g[0]),
    .gate_last    (u_gate.last_g[0]),
    .gate_slot    (u_gate.slot_g[0]),
    .gate_count   (u_gate.count_g[0]),
    .gate_wr_valid(gate_wr_valid),
    .gate_wr_buf  (gate_wr_buf),
    .gate_wr_word (gate_wr_word),
    .gate_wr_data (gate_wr_data),
    .post_wr_valid(post_wr_valid),
    .post_wr_buf  (post_wr_buf),
    .post_wr_word (post_wr_word),
    .post_wr_data (post_wr_data),
    .gate_spans   (u_param.gate_spans),
    .word_drop    (u_param.word_drop)
);
