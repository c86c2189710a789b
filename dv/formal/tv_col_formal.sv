// Formal harness for the tv_col banks and hand-off queue
module tv_col_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         act_out_valid,
    input logic [511:0] act_out_data,
    input logic [289:0] act_out_tag,
    input logic         post_in_ready,
    input logic         track_pick
);

  `include "tv_defs.vh"

  logic col_stall;
  logic col_retire;
  logic col_out_valid;
  logic col_out_eop;
  logic [TV_CH_IDX_W-1:0] col_out_oc;
  logic [TV_TILE_W-1:0] col_out_tile;
  logic [TV_EMPTY_W-1:0] col_out_empty;
  logic [TV_LANES*TV_ACC_W-1:0] col_out_acc;

  tv_col dut (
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
      .col_out_acc  (col_out_acc)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  wire in_eop = act_out_tag[TV_TAG_EOP];
  wire in_first = act_out_tag[TV_TAG_FIRST];
  wire in_last = act_out_tag[TV_TAG_LAST];
  wire [TV_CH_IDX_W-1:0] in_oc = act_out_tag[TV_TAG_OC_LSB+:TV_CH_IDX_W];
  wire [TV_TILE_W-1:0] in_tile = act_out_tag[TV_TAG_TILE_LSB+:TV_TILE_W];
  wire [TV_EMPTY_W-1:0] in_empty = act_out_tag[TV_TAG_EMPTY_LSB+:TV_EMPTY_W];

  wire take = act_out_valid && !col_stall;
  wire take_term = take && !in_eop;
  wire finish = take_term && in_last;
  wire take_eop = take && in_eop;
  wire push = finish || take_eop;
  wire leave = col_out_valid && post_in_ready;
  wire leave_bank = leave && !col_out_eop;
  wire leave_eop = leave && col_out_eop;

  // Stream shape from tv_act: filters never interleave, a token comes
  // between filters, and an item held by a stall does not change
  logic in_filter;
  logic [TV_EMPTY_W-1:0] filter_empty;
  logic held;
  logic [289:0] held_tag;
  logic [7:0] held_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_filter <= 1'b0;
      filter_empty <= '0;
      held <= 1'b0;
      held_tag <= '0;
      held_lane <= '0;
    end else begin
      if (take_term) in_filter <= !in_last;
      if (take_term && in_first) filter_empty <= in_empty;
      held <= act_out_valid && col_stall;
      held_tag <= act_out_tag;
      held_lane <= act_out_data[7:0];
    end
  end

  always @(*) begin
    if (act_out_valid && !in_eop) assume (in_first == !in_filter);
    if (act_out_valid && in_eop) assume (!in_filter);
    if (held) assume (act_out_valid && act_out_tag == held_tag && act_out_data[7:0] == held_lane);
  end

  // Expected bank use: banks alternate per filter
  logic build_bank;
  logic leave_parity;
  logic [1:0] owned;
  logic [3:0] banks_queued;
  logic [3:0] tokens_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_bank <= 1'b0;
      leave_parity <= 1'b0;
      owned <= 2'b00;
      banks_queued <= 4'd0;
      tokens_queued <= 4'd0;
    end else begin
      if (finish) build_bank <= !build_bank;
      if (leave_bank) leave_parity <= !leave_parity;
      if (leave_bank) owned[leave_parity] <= 1'b0;
      if (finish) owned[build_bank] <= 1'b1;
      banks_queued  <= banks_queued + finish - leave_bank;
      tokens_queued <= tokens_queued + take_eop - leave_eop;
    end
  end

  wire [3:0] queued = banks_queued + tokens_queued;
  wire write_bank0 = take_term && !dut.bank_cur;
  wire write_bank1 = take_term && dut.bank_cur;
  wire frees_bank0 = leave_bank && !leave_parity;
  wire frees_bank1 = leave_bank && leave_parity;

  // Tracked item: a finished bank or an end-of-pass token
  localparam integer TRACK_W = 2 + TV_CH_IDX_W + TV_TILE_W + TV_EMPTY_W + TV_ACC_W;
  logic tracking;
  logic track_head;
  logic track_eop;
  logic track_bank;
  logic [TV_CH_IDX_W-1:0] track_oc;
  logic [TV_TILE_W-1:0] track_tile;
  logic [TV_EMPTY_W-1:0] track_empty;
  logic [TV_ACC_W-1:0] track_acc;
  logic [3:0] track_ahead;
  wire [TV_ACC_W-1:0] lane0_next = dut.acc_next[TV_ACC_W-1:0];
  wire [TV_EMPTY_W-1:0] push_empty = take_eop ? in_empty : (in_first ? in_empty : filter_empty);

  tv_formal_track #(
      .DATA_W (TRACK_W),
      .AHEAD_W(4)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (track_pick),
      .push     (push),
      .push_data({take_eop, build_bank, in_oc, in_tile, push_empty, lane0_next}),
      .pop      (leave),
      .count    (queued),
      .tracking (tracking),
      .head     (track_head),
      .data     ({track_eop, track_bank, track_oc, track_tile, track_empty, track_acc}),
      .ahead    (track_ahead)
  );

  // Kind and bank of every queued item in order
  logic [3:0] order_eop;
  logic [3:0] order_bank;
  wire  [3:0] order_slot = queued - leave;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_eop  <= 4'd0;
      order_bank <= 4'd0;
    end else begin
      if (leave) begin
        order_eop  <= {1'b0, order_eop[3:1]};
        order_bank <= {1'b0, order_bank[3:1]};
      end
      if (push) begin
        order_eop[order_slot[1:0]]  <= take_eop;
        order_bank[order_slot[1:0]] <= build_bank;
      end
    end
  end

  logic [28:0] queue_entry[0:3];
  always @(*) begin
    for (int i = 0; i < 4; i++) queue_entry[i] = dut.u_queue.mem[dut.u_queue.rd_ptr[2:0]+i[2:0]];
  end

  // Counts over the queued items, for induction
  logic [3:0] order_tokens;
  logic order_banks_ok;
  always @(*) begin
    logic seen_bank;
    order_tokens = 4'd0;
    order_banks_ok = 1'b1;
    seen_bank = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (i < queued && order_eop[i]) order_tokens = order_tokens + 4'd1;
      if (i < queued && !order_eop[i]) begin
        if (order_bank[i] != (leave_parity ^ seen_bank)) order_banks_ok = 1'b0;
        seen_bank = 1'b1;
      end
    end
  end

  wire [2:0] track_index = dut.u_queue.rd_ptr[2:0] + track_ahead[2:0];
  wire [28:0] track_token = dut.u_queue.mem[track_index];
  wire [TV_ACC_W-1:0] track_bank_lane0 =
      track_bank ? dut.acc_bank1[TV_ACC_W-1:0] : dut.acc_bank0[TV_ACC_W-1:0];

  always @(posedge clk) begin
    if (started && rst_n) begin
      // A bank is never written while tv_post owns it
      assert (!(write_bank0 && owned[0]) || frees_bank0);
      assert (!(write_bank1 && owned[1]) || frees_bank1);
      assert (dut.bank_cur == build_bank);
      assert (!(in_filter && owned[build_bank]));
      assert (dut.bank_full == owned);

      // Queue bounds, so no bank or token is lost at a full queue
      assert (banks_queued <= 4'd2);
      assert (tokens_queued <= 4'd2);
      assert (dut.queue_count == queued);
      assert (dut.eop_count == tokens_queued[1:0]);
      assert (col_out_valid == (queued != 4'd0));

      // Every bank and token leaves once, in finishing order
      assert (!tracking || track_ahead < queued);
      assert (!track_head || col_out_eop == track_eop);
      assert (!(track_head && !track_eop) || (col_out_oc == track_oc &&
          col_out_tile == track_tile && col_out_empty == track_empty &&
          col_out_acc[TV_ACC_W-1:0] == track_acc));
      assert (!(track_head && track_eop) || col_out_empty == track_empty);

      // Tokens keep their place among the banks
      assert (!col_out_valid || col_out_eop == order_eop[0]);
      for (int i = 0; i < 4; i++) begin
        assert (!(i < queued) || (queue_entry[i][28] == order_eop[i] &&
            (order_eop[i] || queue_entry[i][27] == order_bank[i])));
      end

      assert (order_tokens == tokens_queued);
      assert (order_banks_ok);
      assert (banks_queued == owned[0] + owned[1]);
      assert (build_bank == (leave_parity ^ banks_queued[0]));
      assert (!(banks_queued == 4'd1) || owned[leave_parity]);

      // Reachability of a full queue and of a bank refilled as it leaves
      cover (banks_queued == 4'd2 && tokens_queued == 4'd2);
      cover ((write_bank0 && frees_bank0) || (write_bank1 && frees_bank1));

      // Stored token and bank of the tracked item, needed for induction
      assert (!in_filter || dut.bank_empty[dut.bank_cur] == filter_empty);
      assert (!tracking || (track_token[28] == track_eop &&
          track_token[26:0] == {track_oc, track_tile, track_empty}));
      assert (!(tracking && !track_eop) || track_token[27] == track_bank);
      assert (!(tracking && !track_eop) || track_bank_lane0 == track_acc);
    end
  end

endmodule
