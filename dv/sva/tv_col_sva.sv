// Bound checker for tv_col
module tv_col_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          act_out_valid,
    input logic [ 511:0] act_out_data,
    input logic [ 353:0] act_out_tag,
    input logic          col_stall,
    input logic          col_retire,
    input logic          col_out_valid,
    input logic          post_in_ready,
    input logic          col_out_eop,
    input logic [   7:0] col_out_oc,
    input logic [   9:0] col_out_tile,
    input logic [   8:0] col_out_empty,
    input logic [1535:0] col_out_acc,
    input logic          bank_cur,
    input logic          head_bank,
    input logic [   1:0] bank_full,
    input logic [   3:0] queue_count,
    input logic [   1:0] eop_count,
    input logic [1535:0] acc_bank0,
    input logic [1535:0] acc_bank1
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

  wire  take = act_out_valid && !col_stall;
  wire  in_eop = act_out_tag[0];
  wire  in_first = act_out_tag[4];
  wire  in_last = act_out_tag[5];
  wire  in_dense = act_out_tag[33];
  wire  take_term = take && !in_eop;

  // Accumulator range, recomputed lane by lane in 32 bits. Dense lane shifts
  // are 3 bits, so an INT8 digit reaches << 7.
  logic overflow;
  logic shift_high;
  always_comb begin
    overflow   = 1'b0;
    shift_high = 1'b0;
    for (int lane = 0; lane < 64; lane++) begin
      logic signed [31:0] a, term, old, sum;
      logic nz, neg;
      logic [2:0] s;
      a = 32'(signed'(act_out_data[lane*8+:8]));
      nz = in_dense ? act_out_tag[34+lane] : 1'b1;
      neg = in_dense ? act_out_tag[98+lane] : act_out_tag[1];
      s = in_dense ? act_out_tag[162+3*lane+:3] : {1'b0, act_out_tag[3:2]};
      if (nz && s[2]) shift_high = 1'b1;
      term = nz ? (a <<< s) : 32'sd0;
      if (neg) term = -term;
      old = in_first ? 32'sd0 :
          32'(signed'(bank_cur ? acc_bank1[lane*24+:24] : acc_bank0[lane*24+:24]));
      sum = old + term;
      if (sum > 32'sd8388607 || sum < -32'sd8388608) overflow = 1'b1;
    end
  end

  a_no_overflow :
  assert property (take_term |-> !overflow);

  // INT8 dense bound: an element adds at most 128 x 128 in every lane, and
  // a pass has at most 320 elements (I + H of a GRU gate pass), so no lane
  // passes 320 x 2^14 in magnitude
  logic signed [31:0] lane_peak;
  always_comb begin
    lane_peak = 0;
    for (int lane = 0; lane < 64; lane++) begin
      logic signed [31:0] v;
      v = 32'(signed'(bank_cur ? acc_bank1[lane*24+:24] : acc_bank0[lane*24+:24]));
      if (v < 0) v = -v;
      if (v > lane_peak) lane_peak = v;
    end
  end
  a_dense8_bound :
  assert property (take_term && in_dense && !in_first |-> lane_peak <= 32'sd5242880);

  c_dense_shift_high :
  cover property (take_term && in_dense && shift_high);

  // Term stream shape: filters do not interleave and a pass ends between them
  logic in_filter;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_filter <= 1'b0;
    else if (take_term) in_filter <= !in_last;
  end

  a_first_opens_filter :
  assert property (take_term && in_first |-> !in_filter);
  a_later_term_in_filter :
  assert property (take_term && !in_first |-> in_filter);
  a_eop_between_filters :
  assert property (take && in_eop |-> !in_filter);

  // Banks and queue
  wire head_bank_leaves = col_out_valid && post_in_ready && !col_out_eop && (head_bank == bank_cur);
  a_first_into_free_bank :
  assert property (take_term && in_first |-> !bank_full[bank_cur] || head_bank_leaves);
  a_queue_bound :
  assert property (queue_count <= 4'd4 && eop_count <= 2'd2);
  a_retire :
  assert property (col_retire == take_term);

  // Hand-off held until taken
  a_out_stable :
  assert property (col_out_valid && !post_in_ready |=> col_out_valid && $stable(
      col_out_eop
  ) && $stable(
      col_out_oc
  ) && $stable(
      col_out_tile
  ) && $stable(
      col_out_empty
  ) && (col_out_eop || $stable(
      col_out_acc
  )));

  // Input held under stall
  a_stall_hold :
  assert property (act_out_valid && col_stall |=> act_out_valid && $stable(
      act_out_tag
  ) && $stable(
      act_out_data
  ));

  // A bank is never written while tv_post owns it
  a_no_write_owned :
  assert property (take_term |-> !bank_full[bank_cur] || head_bank_leaves);
  a_owned_bank0_held :
  assert property (bank_full[0] && !(col_out_valid && post_in_ready && !col_out_eop && !head_bank)
      |=> $stable(acc_bank0));
  a_owned_bank1_held :
  assert property (bank_full[1] && !(col_out_valid && post_in_ready && !col_out_eop && head_bank)
      |=> $stable(acc_bank1));

  // Every finished bank and end-of-pass token leaves once, in finishing order
  typedef struct packed {
    logic       eop;
    logic [7:0] oc;
    logic [9:0] tile;
    logic [8:0] empty;
  } item_t;

  item_t model[$];
  item_t model_head;
  int model_size;
  logic [8:0] filter_empty;
  wire take_eop = take && in_eop;
  wire finish = take_term && in_last;
  wire [8:0] in_empty = act_out_tag[32:24];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      filter_empty <= '0;
    end else begin
      if (take_term && in_first) filter_empty <= in_empty;
      if (col_out_valid && post_in_ready && model.size() != 0) void'(model.pop_front());
      if (finish || take_eop)
        model.push_back('{eop: take_eop, oc: act_out_tag[13:6], tile: act_out_tag[23:14],
                          empty: (take_eop || in_first) ? in_empty : filter_empty});
    end
  end

  always_comb begin
    model_size = model.size();
    model_head = (model.size() != 0) ? model[0] : '0;
  end

  a_out_exact :
  assert property (col_out_valid == (model_size != 0));
  a_out_order :
  assert property (col_out_valid |-> col_out_eop == model_head.eop &&
      col_out_empty == model_head.empty &&
      (col_out_eop || (col_out_oc == model_head.oc && col_out_tile == model_head.tile)));

  c_stall_on_bank :
  cover property (act_out_valid && col_stall && !in_eop);
  c_stall_on_eop :
  cover property (act_out_valid && col_stall && in_eop);
  c_queue_full :
  cover property (queue_count == 4'd4);

endmodule

bind tv_col tv_col_sva u_tv_col_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .act_out_valid(act_out_valid),
    .act_out_data (act_out_data),
    .act_out_tag  (act_out_tag),
    .col_stall    (col_stall),
    .col_retire   (col_retire),
    .col_out_valid(col_out_valid),
    .post_in_ready(post_in_ready),
    .col_out_eop  (col_out_eop),
    .col_out_oc   (col_out_oc),
    .col_out_tile (col_out_tile),
    .col_out_empty(col_out_empty),
    .col_out_acc  (col_out_acc),
    .bank_cur     (bank_cur),
    .head_bank    (head_bank),
    .bank_full    (bank_full),
    .queue_count  (queue_count),
    .eop_count    (eop_count),
    .acc_bank0    (acc_bank0),
    .acc_bank1    (acc_bank1)
);
