// Multiplier column.
// Every lane shifts its INT8 activation by the term's digit and adds or
// subtracts it into a 24-bit accumulator. Two banks alternate per filter, so
// a finished filter waits for tv_post in one bank while the next one builds up
// in the other. Finished banks and end-of-pass tokens leave in arrival order
// through a four-entry queue.
module tv_col (
    clk,
    rst_n,
    act_out_valid,
    act_out_data,
    act_out_tag,
    col_stall,
    col_retire,
    col_out_valid,
    post_in_ready,
    col_out_eop,
    col_out_oc,
    col_out_tile,
    col_out_empty,
    col_out_acc
);

  `include "tv_defs.vh"
  `include "tv_col_defs.vh"

  input wire clk;
  input wire rst_n;

  // Terms with activations from tv_act
  input wire act_out_valid;
  input wire [TV_WORD_W-1:0] act_out_data;
  input wire [TV_TAG_W-1:0] act_out_tag;
  output wire col_stall;
  output wire col_retire;

  // Finished banks to tv_post
  output wire col_out_valid;
  input wire post_in_ready;
  output wire col_out_eop;
  output wire [TV_CH_IDX_W-1:0] col_out_oc;
  output wire [TV_TILE_W-1:0] col_out_tile;
  output wire [TV_EMPTY_W-1:0] col_out_empty;
  output wire [TV_LANES*TV_ACC_W-1:0] col_out_acc;

  localparam integer TOKEN_W = 2 + TV_CH_IDX_W + TV_TILE_W + TV_EMPTY_W;

  // Term fields
  wire in_eop = act_out_tag[TV_TAG_EOP];
  wire in_first = act_out_tag[TV_TAG_FIRST];
  wire in_last = act_out_tag[TV_TAG_LAST];
  wire in_dense = act_out_tag[TV_TAG_DENSE];
  wire in_neg = act_out_tag[TV_TAG_NEG];
  wire [1:0] in_shift = act_out_tag[TV_TAG_SHIFT_LSB+:TV_DIGIT_SHIFT_W];
  wire [TV_CH_IDX_W-1:0] in_oc = act_out_tag[TV_TAG_OC_LSB+:TV_CH_IDX_W];
  wire [TV_TILE_W-1:0] in_tile = act_out_tag[TV_TAG_TILE_LSB+:TV_TILE_W];
  wire [TV_EMPTY_W-1:0] in_empty = act_out_tag[TV_TAG_EMPTY_LSB+:TV_EMPTY_W];

  // Bank and queue state
  reg bank_cur;
  reg [1:0] bank_full;
  reg [TV_EMPTY_W-1:0] bank_empty[0:1];
  wire [TOKEN_W-1:0] head_token;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TV_COL_QUEUE_PTR_W:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] eop_count;

  // Stall and retire
  // The stall is built from flops only, ours and post_in_ready, because it
  // fans out to every enable of the tv_act read pipeline. A bank or token
  // leaving the queue in this cycle already counts as gone.
  wire head_leaves = col_out_valid && post_in_ready;
  wire head_eop = head_token[TOKEN_W-1];
  wire head_bank = head_token[TOKEN_W-2];
  wire cur_leaves = head_leaves && !head_eop && (head_bank == bank_cur);
  wire cur_busy = (bank_cur ? bank_full[1] : bank_full[0]) && !cur_leaves;
  wire eop_blocked = (eop_count == TV_COL_EOP_MAX[1:0]) && !(head_leaves && head_eop);
  assign col_stall = act_out_valid && (in_eop ? eop_blocked : (in_first && cur_busy));

  wire take = act_out_valid && !col_stall;
  wire take_term = take && !in_eop;
  wire take_eop = take && in_eop;
  assign col_retire = take_term;

  // Lane arithmetic
  reg     [TV_LANES*TV_ACC_W-1:0] acc_bank0;
  reg     [TV_LANES*TV_ACC_W-1:0] acc_bank1;
  reg     [TV_LANES*TV_ACC_W-1:0] acc_next;

  integer                         lane;
  reg                             lane_nz;
  reg                             lane_neg;
  reg     [  TV_LANE_SHIFT_W-1:0] lane_shift;
  reg     [    TV_COL_TERM_W-1:0] lane_term;
  reg     [         TV_ACC_W-1:0] lane_old;

  always @(*) begin
    for (lane = 0; lane < TV_LANES; lane = lane + 1) begin
      if (in_dense) begin
        lane_nz    = act_out_tag[TV_TAG_LANE_NZ_LSB+lane];
        lane_neg   = act_out_tag[TV_TAG_LANE_NEG_LSB+lane];
        lane_shift = act_out_tag[TV_TAG_LANE_SHIFT_LSB+lane*TV_LANE_SHIFT_W+:TV_LANE_SHIFT_W];
      end else begin
        lane_nz    = 1'b1;
        lane_neg   = in_neg;
        lane_shift = {1'b0, in_shift};
      end
      lane_term = {{(TV_COL_TERM_W - TV_ACT_W) {act_out_data[lane*TV_ACT_W+TV_ACT_W-1]}},
                   act_out_data[lane*TV_ACT_W+:TV_ACT_W]} << lane_shift;
      if (!lane_nz) begin
        lane_term = {TV_COL_TERM_W{1'b0}};
      end else if (lane_neg) begin
        lane_term = -lane_term;
      end
      lane_old = bank_cur ? acc_bank1[lane*TV_ACC_W+:TV_ACC_W] : acc_bank0[lane*TV_ACC_W+:TV_ACC_W];
      if (in_first) begin
        lane_old = {TV_ACC_W{1'b0}};
      end
      acc_next[lane*TV_ACC_W+:TV_ACC_W] = lane_old +
          {{(TV_ACC_W - TV_COL_TERM_W) {lane_term[TV_COL_TERM_W-1]}}, lane_term};
    end
  end

  always @(posedge clk) begin
    if (take_term && !bank_cur) begin
      acc_bank0 <= acc_next;
    end
    if (take_term && bank_cur) begin
      acc_bank1 <= acc_next;
    end
  end

  // Filter bookkeeping
  wire pop = head_leaves;
  wire finish = take_term && in_last;
  wire push = finish || take_eop;
  wire [TV_EMPTY_W-1:0] finish_empty = in_first ? in_empty : bank_empty[bank_cur];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_cur      <= 1'b0;
      bank_full     <= 2'b00;
      bank_empty[0] <= {TV_EMPTY_W{1'b0}};
      bank_empty[1] <= {TV_EMPTY_W{1'b0}};
    end else begin
      if (take_term && in_first) begin
        bank_empty[bank_cur] <= in_empty;
      end
      if (finish) begin
        bank_cur <= !bank_cur;
      end
      // A one-term filter can refill the bank that leaves in the same cycle
      if (pop && !head_eop) begin
        bank_full[head_bank] <= 1'b0;
      end
      if (finish) begin
        bank_full[bank_cur] <= 1'b1;
      end
    end
  end

  // Hand-off queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_room;
  /* verilator lint_on UNUSEDSIGNAL */

  tv_fifo #(
      .WIDTH (TOKEN_W),
      .DEPTH (TV_COL_QUEUE_DEPTH),
      .ADDR_W(TV_COL_QUEUE_PTR_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(queue_room),
      .push_data ({take_eop, bank_cur, in_oc, in_tile, take_eop ? in_empty : finish_empty}),
      .pop_valid (col_out_valid),
      .pop_ready (pop),
      .pop_data  (head_token),
      .level     (queue_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eop_count <= 2'd0;
    end else begin
      eop_count <= eop_count + {1'b0, take_eop} - {1'b0, pop && head_eop};
    end
  end

  // Outputs
  assign col_out_eop = head_eop;
  assign col_out_oc = head_token[TV_TILE_W+TV_EMPTY_W+:TV_CH_IDX_W];
  assign col_out_tile = head_token[TV_EMPTY_W+:TV_TILE_W];
  assign col_out_empty = head_token[0+:TV_EMPTY_W];
  assign col_out_acc = head_bank ? acc_bank1 : acc_bank0;

endmodule
