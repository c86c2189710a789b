// INT8 dense term source for fully connected and GRU gate passes.
// A walk visits, group by group, the live elements of the pass (x, then h)
// and fetches the one or two slot words of each into a small element FIFO.
// The walk starts on a queued pass as soon as it has finished the running
// one, so the next pass's first elements wait in the FIFO when it begins.
// Each element then leaves as four term cycles, cycle k carrying every
// lane's CSD digit of bit pair k.
module tv_wdec_dense8 (
    clk,
    rst_n,
    queued,
    queued_word,
    queued_in_ch,
    queued_h_ch,
    queued_out_ch,
    queued_live_x,
    queued_live_h,
    restart,
    active,
    slot_req,
    slot_addr,
    slot_gnt,
    slot_rvalid,
    slot_rdata,
    done,
    dropped,
    term_valid,
    term_ready,
    term_eop,
    term_first,
    term_last,
    term_oc,
    term_ic,
    term_h,
    term_lane_nz,
    term_lane_neg,
    term_lane_shift
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire queued;
  input wire [TV_SLOT_ADDR_W-1:0] queued_word;
  input wire [TV_CH_W-1:0] queued_in_ch;
  input wire [TV_GRU_H_W-1:0] queued_h_ch;
  input wire [TV_CH_W-1:0] queued_out_ch;
  input wire [TV_CH_MAX-1:0] queued_live_x;
  input wire [TV_GRU_H_MAX-1:0] queued_live_h;
  input wire restart;
  input wire active;
  output wire slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] slot_addr;
  input wire slot_gnt;
  input wire slot_rvalid;
  input wire [TV_SLOT_WORD_W-1:0] slot_rdata;
  output wire done;
  output reg [TV_DROP_COUNT_W-1:0] dropped;
  output wire term_valid;
  input wire term_ready;
  output wire term_eop;
  output wire term_first;
  output wire term_last;
  output wire [TV_CH_IDX_W-1:0] term_oc;
  output wire [TV_CH_IDX_W-1:0] term_ic;
  output wire term_h;
  output wire [TV_LANES-1:0] term_lane_nz;
  output wire [TV_LANES-1:0] term_lane_neg;
  output wire [TV_LANES*TV_LANE_SHIFT_W-1:0] term_lane_shift;

  localparam integer H_IDX_W = TV_GRU_H_W - 1;

  // Walk of the pass being fetched
  reg [1:0] walk_state;
  reg queued_walked;
  reg [TV_SLOT_ADDR_W-1:0] walk_base;
  reg [TV_CH_W-1:0] walk_in_ch;
  reg [TV_CH_MAX-1:0] walk_live_x;
  reg [TV_GRU_H_MAX-1:0] walk_live_h;
  reg [TV_WDEC_GROUP_W-1:0] walk_group;
  reg [TV_WDEC_GROUP_W-1:0] walk_group_last;
  reg walk_wide_last;
  reg walk_h;
  reg [TV_CH_IDX_W-1:0] walk_idx;
  reg walk_first;
  reg walk_half;
  reg [TV_SLOT_ADDR_W-1:0] walk_addr;

  wire walk_start = (walk_state == TV_WDEC_WALK_IDLE) && queued && !queued_walked;
  wire walk_seek = walk_state == TV_WDEC_WALK_SEEK;
  wire walk_fetch = walk_state == TV_WDEC_WALK_FETCH;
  wire walk_wide = (walk_group != walk_group_last) || walk_wide_last;

  wire [TV_CH_W-1:0] queued_out_last = queued_out_ch - 1'b1;
  wire unused_out_last = ^{queued_out_last[TV_CH_W-1], queued_out_last[4:0]};

  // Next live element, x before h. A seek looks from the group's start.
  wire [TV_CH_W-1:0] from_x = walk_seek ? {TV_CH_W{1'b0}} : walk_h ? TV_CH_MAX[TV_CH_W-1:0] :
      {1'b0, walk_idx} + 1'b1;
  wire [TV_GRU_H_W-1:0] from_h = (walk_seek || !walk_h) ? {TV_GRU_H_W{1'b0}} :
      {1'b0, walk_idx[H_IDX_W-1:0]} + 1'b1;
  wire found_x;
  wire [TV_CH_IDX_W-1:0] index_x;
  wire found_h;
  wire [H_IDX_W-1:0] index_h;

  tv_wdec_find #(
      .INDEX_W(TV_CH_IDX_W)
  ) u_find_x (
      .bits (walk_live_x & ({TV_CH_MAX{1'b1}} << from_x)),
      .found(found_x),
      .index(index_x)
  );

  tv_wdec_find #(
      .INDEX_W(H_IDX_W)
  ) u_find_h (
      .bits (walk_live_h & ({TV_GRU_H_MAX{1'b1}} << from_h)),
      .found(found_h),
      .index(index_h)
  );

  // A group with nothing live runs the pass's first element
  wire next_found = found_x || found_h;
  wire next_h = found_x ? 1'b0 : found_h ? 1'b1 : walk_in_ch == {TV_CH_W{1'b0}};
  wire [TV_CH_IDX_W-1:0] next_idx = found_x ? index_x :
      found_h ? {{(TV_CH_IDX_W - H_IDX_W) {1'b0}}, index_h} : {TV_CH_IDX_W{1'b0}};
  wire [TV_WDEC_SEQ_W-1:0] next_seq = {{(TV_WDEC_SEQ_W - TV_CH_IDX_W) {1'b0}}, next_idx} +
      (next_h ? {{(TV_WDEC_SEQ_W - TV_CH_W) {1'b0}}, walk_in_ch} : {TV_WDEC_SEQ_W{1'b0}});
  wire [TV_SLOT_ADDR_W-1:0] next_offset = walk_wide ? {next_seq[TV_SLOT_ADDR_W-2:0], 1'b0} :
      next_seq[TV_SLOT_ADDR_W-1:0];
  wire [TV_SLOT_ADDR_W-1:0] next_addr = walk_base + next_offset;
  wire unused_seq_top = next_seq[TV_WDEC_SEQ_W-1];
  wire [TV_SLOT_ADDR_W-1:0] group_words = {
    {(TV_SLOT_ADDR_W - TV_CH_W - 1) {1'b0}}, walk_in_ch, 1'b0
  };

  // Element credit against the FIFO
  wire [TV_WDEC_D8_ADDR_W:0] fifo_level;
  reg [TV_WDEC_D8_ADDR_W:0] in_flight;
  wire [TV_WDEC_D8_ADDR_W+1:0] claimed = {1'b0, fifo_level} + {1'b0, in_flight};
  wire credit_ok = claimed < TV_WDEC_D8_DEPTH[TV_WDEC_D8_ADDR_W+1:0];

  assign slot_req  = walk_fetch && (walk_half || credit_ok);
  assign slot_addr = walk_addr + {{(TV_SLOT_ADDR_W - 1) {1'b0}}, walk_half};

  wire grant = slot_req && slot_gnt;
  wire element_end = !walk_wide || walk_half;
  wire group_end = !next_found;
  wire pass_end = group_end && (walk_group == walk_group_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state      <= TV_WDEC_WALK_IDLE;
      queued_walked   <= 1'b0;
      walk_base       <= {TV_SLOT_ADDR_W{1'b0}};
      walk_in_ch      <= {TV_CH_W{1'b0}};
      walk_live_x     <= {TV_CH_MAX{1'b0}};
      walk_live_h     <= {TV_GRU_H_MAX{1'b0}};
      walk_group      <= {TV_WDEC_GROUP_W{1'b0}};
      walk_group_last <= {TV_WDEC_GROUP_W{1'b0}};
      walk_wide_last  <= 1'b0;
      walk_h          <= 1'b0;
      walk_idx        <= {TV_CH_IDX_W{1'b0}};
      walk_first      <= 1'b0;
      walk_half       <= 1'b0;
      walk_addr       <= {TV_SLOT_ADDR_W{1'b0}};
    end else begin
      if (restart) begin
        queued_walked <= 1'b0;
      end else if (walk_start) begin
        queued_walked <= 1'b1;
      end

      if (walk_start) begin
        walk_state      <= TV_WDEC_WALK_SEEK;
        walk_base       <= queued_word;
        walk_in_ch      <= queued_in_ch;
        walk_live_x     <= queued_live_x;
        walk_live_h     <= queued_live_h;
        walk_group      <= {TV_WDEC_GROUP_W{1'b0}};
        walk_group_last <= queued_out_last[TV_CH_IDX_W-1-:TV_WDEC_GROUP_W];
        walk_wide_last  <= queued_out_last[5];
      end else if (walk_seek) begin
        walk_state <= TV_WDEC_WALK_FETCH;
        walk_h     <= next_h;
        walk_idx   <= next_idx;
        walk_first <= 1'b1;
        walk_half  <= 1'b0;
        walk_addr  <= next_addr;
      end else if (grant && !element_end) begin
        walk_half <= 1'b1;
      end else if (grant) begin
        walk_half  <= 1'b0;
        walk_first <= 1'b0;
        if (!group_end) begin
          walk_h    <= next_h;
          walk_idx  <= next_idx;
          walk_addr <= next_addr;
        end else if (pass_end) begin
          walk_state <= TV_WDEC_WALK_IDLE;
        end else begin
          walk_state <= TV_WDEC_WALK_SEEK;
          walk_group <= walk_group + 1'b1;
          walk_base  <= walk_base + group_words;
        end
      end
    end
  end

  // Words in flight, two cycles to data
  localparam integer META_W = TV_WDEC_D8_E_W - TV_WDEC_D8_WEIGHTS_W;

  wire [META_W-1:0] grant_meta = {walk_group, pass_end, group_end, walk_first, walk_h, walk_idx};
  reg flight1_valid;
  reg flight1_end;
  reg flight1_wide;
  reg [META_W-1:0] flight1_meta;
  reg flight2_valid;
  reg flight2_end;
  reg flight2_wide;
  reg [META_W-1:0] flight2_meta;
  reg [TV_SLOT_WORD_W-1:0] low_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight1_valid <= 1'b0;
      flight1_end   <= 1'b0;
      flight1_wide  <= 1'b0;
      flight1_meta  <= {META_W{1'b0}};
      flight2_valid <= 1'b0;
      flight2_end   <= 1'b0;
      flight2_wide  <= 1'b0;
      flight2_meta  <= {META_W{1'b0}};
    end else begin
      flight1_valid <= grant;
      flight1_end   <= element_end;
      flight1_wide  <= walk_wide;
      flight1_meta  <= grant_meta;
      flight2_valid <= flight1_valid;
      flight2_end   <= flight1_end;
      flight2_wide  <= flight1_wide;
      flight2_meta  <= flight1_meta;
    end
  end

  wire word_back = slot_rvalid && flight2_valid;
  wire push = word_back && flight2_end;

  always @(posedge clk) begin
    if (word_back && !flight2_end) begin
      low_word <= slot_rdata;
    end
  end

  wire [TV_WDEC_D8_WEIGHTS_W-1:0] push_weights = flight2_wide ? {slot_rdata, low_word} :
      {{TV_SLOT_WORD_W{1'b0}}, slot_rdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= {(TV_WDEC_D8_ADDR_W + 1) {1'b0}};
    end else if ((grant && !walk_half) && !push) begin
      in_flight <= in_flight + 1'b1;
    end else if (push && !(grant && !walk_half)) begin
      in_flight <= in_flight - 1'b1;
    end
  end

  // Element FIFO
  wire unused_push_ready;
  wire head_valid;
  wire head_pop;
  wire [TV_WDEC_D8_E_W-1:0] head;

  tv_fifo #(
      .WIDTH (TV_WDEC_D8_E_W),
      .DEPTH (TV_WDEC_D8_DEPTH),
      .ADDR_W(TV_WDEC_D8_ADDR_W)
  ) u_elements (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(unused_push_ready),
      .push_data ({flight2_meta, push_weights}),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .level     (fifo_level)
  );

  // Lane digits of the head element
  wire [TV_LANES*TV_DENSE8_CYCLES-1:0] pair_nz;
  wire [TV_LANES*TV_DENSE8_CYCLES-1:0] pair_neg;
  wire [TV_LANES*TV_DENSE8_CYCLES-1:0] pair_odd;

  genvar lane;
  generate
    for (lane = 0; lane < TV_LANES; lane = lane + 1) begin : g_lane
      tv_wdec_recode8 u_recode (
          .value   (head[8*lane+:8]),
          .pair_nz (pair_nz[TV_DENSE8_CYCLES*lane+:TV_DENSE8_CYCLES]),
          .pair_neg(pair_neg[TV_DENSE8_CYCLES*lane+:TV_DENSE8_CYCLES]),
          .pair_odd(pair_odd[TV_DENSE8_CYCLES*lane+:TV_DENSE8_CYCLES])
      );
    end
  endgenerate

  // Term cycles
  reg [1:0] cycle;
  reg eop_phase;

  generate
    for (lane = 0; lane < TV_LANES; lane = lane + 1) begin : g_term
      wire [TV_DENSE8_CYCLES-1:0] nz = pair_nz[TV_DENSE8_CYCLES*lane+:TV_DENSE8_CYCLES];
      wire [TV_DENSE8_CYCLES-1:0] neg = pair_neg[TV_DENSE8_CYCLES*lane+:TV_DENSE8_CYCLES];
      wire [TV_DENSE8_CYCLES-1:0] odd = pair_odd[TV_DENSE8_CYCLES*lane+:TV_DENSE8_CYCLES];
      wire digit = !eop_phase && nz[cycle];

      assign term_lane_nz[lane] = digit;
      assign term_lane_neg[lane] = digit && neg[cycle];
      assign term_lane_shift[TV_LANE_SHIFT_W*lane+:TV_LANE_SHIFT_W] = digit ? {cycle, odd[cycle]} :
          {TV_LANE_SHIFT_W{1'b0}};
    end
  endgenerate

  wire cycle_last = cycle == 2'd3;

  assign term_valid = active && (eop_phase || head_valid);
  assign term_eop = eop_phase;
  assign term_first = !eop_phase && (cycle == 2'd0) && head[TV_WDEC_D8_E_FIRST];
  assign term_last = !eop_phase && cycle_last && head[TV_WDEC_D8_E_LAST];
  assign term_oc = eop_phase ? {TV_CH_IDX_W{1'b0}} :
      {{(TV_CH_IDX_W - TV_WDEC_GROUP_W) {1'b0}}, head[TV_WDEC_D8_E_GROUP+:TV_WDEC_GROUP_W]};
  assign term_ic = eop_phase ? {TV_CH_IDX_W{1'b0}} : head[TV_WDEC_D8_E_IDX+:TV_CH_IDX_W];
  assign term_h = !eop_phase && head[TV_WDEC_D8_E_H];

  wire fire = term_valid && term_ready;

  assign head_pop = fire && !eop_phase && cycle_last;
  assign done = fire && eop_phase;

  // Elements of the whole pass, every group counted
  reg [TV_DROP_COUNT_W-1:0] area;
  wire [TV_DROP_COUNT_W-1:0] elements = {{(TV_DROP_COUNT_W - TV_CH_W) {1'b0}}, queued_in_ch} +
      {{(TV_DROP_COUNT_W - TV_GRU_H_W) {1'b0}}, queued_h_ch};

  always @(*) begin
    case (queued_out_last[TV_CH_IDX_W-1-:TV_WDEC_GROUP_W])
      2'd0: area = elements;
      2'd1: area = elements << 1;
      2'd2: area = (elements << 1) + elements;
      default: area = elements << 2;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle     <= 2'd0;
      eop_phase <= 1'b0;
      dropped   <= {TV_DROP_COUNT_W{1'b0}};
    end else if (restart) begin
      cycle     <= 2'd0;
      eop_phase <= 1'b0;
      dropped   <= area;
    end else if (fire) begin
      cycle <= eop_phase ? 2'd0 : cycle + 2'd1;
      if (eop_phase) begin
        eop_phase <= 1'b0;
      end else if (cycle_last && head[TV_WDEC_D8_E_END]) begin
        eop_phase <= 1'b1;
      end
      if (head_pop) begin
        dropped <= dropped - 1'b1;
      end
    end
  end

endmodule
