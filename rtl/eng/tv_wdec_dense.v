// Dense mode term source for fully connected layers.
// Every window word holds the 64 lane weights of one input element, and we
// send it as one term, or as two when any lane needs a second CSD digit. The
// fetch brings only the words of live elements, in the order we walk them
// here, and we count the words it left out for the pass's drop report.
module tv_wdec_dense (
    clk,
    rst_n,
    restart,
    next_in_ch,
    next_out_ch,
    next_first,
    next_last,
    live,
    active,
    win_word0,
    win_valid0,
    win_pop,
    done,
    dropped,
    term_valid,
    term_ready,
    term_eop,
    term_first,
    term_last,
    term_oc,
    term_ic,
    term_lane_nz,
    term_lane_neg,
    term_lane_shift
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire [TV_CH_W-1:0] next_in_ch;
  input wire [TV_CH_W-1:0] next_out_ch;
  input wire [TV_CH_IDX_W-1:0] next_first;
  input wire [TV_CH_IDX_W-1:0] next_last;
  input wire [TV_CH_MAX-1:0] live;
  input wire active;
  input wire [TV_SLOT_WORD_W-1:0] win_word0;
  input wire win_valid0;
  output wire win_pop;
  output wire done;
  output reg [TV_DROP_COUNT_W-1:0] dropped;
  output wire term_valid;
  input wire term_ready;
  output wire term_eop;
  output wire term_first;
  output wire term_last;
  output wire [TV_CH_IDX_W-1:0] term_oc;
  output wire [TV_CH_IDX_W-1:0] term_ic;
  output reg [TV_LANES-1:0] term_lane_nz;
  output reg [TV_LANES-1:0] term_lane_neg;
  output reg [TV_LANES*TV_LANE_SHIFT_W-1:0] term_lane_shift;

  reg [TV_CH_IDX_W-1:0] ic_first;
  reg [TV_CH_IDX_W-1:0] ic_last;
  reg [TV_WDEC_GROUP_W-1:0] group_last;
  reg [TV_CH_IDX_W-1:0] index;
  reg [TV_WDEC_GROUP_W-1:0] group;
  reg second;
  reg eop_phase;

  wire [TV_CH_W-1:0] out_ch_last = next_out_ch - 1'b1;
  wire unused_counts = ^{out_ch_last[TV_CH_W-1], out_ch_last[5:0]};

  // Words of the whole dense area, IN_CH per group
  reg [TV_DROP_COUNT_W-1:0] area_words;
  wire [TV_DROP_COUNT_W-1:0] in_ch_words = {{(TV_DROP_COUNT_W - TV_CH_W) {1'b0}}, next_in_ch};

  always @(*) begin
    case (out_ch_last[TV_CH_IDX_W-1-:TV_WDEC_GROUP_W])
      2'd0: area_words = in_ch_words;
      2'd1: area_words = in_ch_words << 1;
      2'd2: area_words = (in_ch_words << 1) + in_ch_words;
      default: area_words = in_ch_words << 2;
    endcase
  end

  // Lane digits
  wire [TV_LANES-1:0] first_nz;
  wire [TV_LANES-1:0] first_neg;
  wire [TV_LANES*TV_DIGIT_SHIFT_W-1:0] first_shift;
  wire [TV_LANES-1:0] second_nz;
  wire [TV_LANES-1:0] second_neg;
  wire [TV_LANES*TV_DIGIT_SHIFT_W-1:0] second_shift;

  genvar lane;
  generate
    for (lane = 0; lane < TV_LANES; lane = lane + 1) begin : g_lane
      tv_wdec_csd u_csd (
          .value       (win_word0[4*lane+:4]),
          .first_nz    (first_nz[lane]),
          .first_neg   (first_neg[lane]),
          .first_shift (first_shift[TV_DIGIT_SHIFT_W*lane+:TV_DIGIT_SHIFT_W]),
          .second_nz   (second_nz[lane]),
          .second_neg  (second_neg[lane]),
          .second_shift(second_shift[TV_DIGIT_SHIFT_W*lane+:TV_DIGIT_SHIFT_W])
      );
    end
  endgenerate

  wire two_digits = |second_nz;

  // INT4 digits reach shift 3, so the top bit of each lane shift is 0
  function automatic [TV_LANES*TV_LANE_SHIFT_W-1:0] widen_shift;
    input [TV_LANES*TV_DIGIT_SHIFT_W-1:0] shifts;
    integer digit;
    begin
      for (digit = 0; digit < TV_LANES; digit = digit + 1) begin
        widen_shift[TV_LANE_SHIFT_W*digit+:TV_LANE_SHIFT_W] = {
          1'b0, shifts[TV_DIGIT_SHIFT_W*digit+:TV_DIGIT_SHIFT_W]
        };
      end
    end
  endfunction

  always @(*) begin
    if (second) begin
      term_lane_nz    = second_nz;
      term_lane_neg   = second_neg;
      term_lane_shift = widen_shift(second_shift);
    end else begin
      term_lane_nz    = first_nz;
      term_lane_neg   = first_neg;
      term_lane_shift = widen_shift(first_shift);
    end
    if (eop_phase) begin
      term_lane_nz    = {TV_LANES{1'b0}};
      term_lane_neg   = {TV_LANES{1'b0}};
      term_lane_shift = {(TV_LANES * TV_LANE_SHIFT_W) {1'b0}};
    end
  end

  wire word_done = second || !two_digits;
  wire index_end = index == ic_last;
  wire group_end = group == group_last;

  assign term_valid = active && (eop_phase || win_valid0);
  assign term_eop = eop_phase;
  assign term_first = !eop_phase && !second && (index == ic_first);
  assign term_last = !eop_phase && word_done && index_end;
  assign term_oc = {{(TV_CH_IDX_W - TV_WDEC_GROUP_W) {1'b0}}, group};
  assign term_ic = index;

  wire fire = term_valid && term_ready;

  assign win_pop = fire && !eop_phase && word_done;
  assign done = fire && eop_phase;

  // Next live element of the group
  wire unused_step_found;
  wire [TV_CH_IDX_W-1:0] step_index;

  tv_wdec_find #(
      .INDEX_W(TV_CH_IDX_W)
  ) u_step (
      .bits (live & (({TV_CH_MAX{1'b1}} << index) << 1)),
      .found(unused_step_found),
      .index(step_index)
  );

  // Input and group counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_first   <= {TV_CH_IDX_W{1'b0}};
      ic_last    <= {TV_CH_IDX_W{1'b0}};
      group_last <= {TV_WDEC_GROUP_W{1'b0}};
      index      <= {TV_CH_IDX_W{1'b0}};
      group      <= {TV_WDEC_GROUP_W{1'b0}};
      second     <= 1'b0;
      eop_phase  <= 1'b0;
      dropped    <= {TV_DROP_COUNT_W{1'b0}};
    end else if (restart) begin
      ic_first   <= next_first;
      ic_last    <= next_last;
      group_last <= out_ch_last[TV_CH_IDX_W-1-:TV_WDEC_GROUP_W];
      index      <= next_first;
      group      <= {TV_WDEC_GROUP_W{1'b0}};
      second     <= 1'b0;
      eop_phase  <= 1'b0;
      dropped    <= area_words;
    end else if (fire) begin
      if (win_pop) begin
        dropped <= dropped - 1'b1;
      end
      if (eop_phase) begin
        eop_phase <= 1'b0;
      end else if (!word_done) begin
        second <= 1'b1;
      end else begin
        second <= 1'b0;
        if (index_end) begin
          index <= ic_first;
          if (group_end) begin
            eop_phase <= 1'b1;
          end else begin
            group <= group + 1'b1;
          end
        end else begin
          index <= step_index;
        end
      end
    end
  end

endmodule
