// Run-length decoder of the sparse weight stream.
// Each cycle takes one step, or a pair of consecutive steps, from the word
// window. The position is kept as tap, input channel and output channel
// digits, each stage carrying the positions of both steps, and the output
// channel stage discards a second step behind a first one that ends the pass.
// Each group that places a weight or ends the pass leaves the last stage as
// one step for the step queue. The decoder never looks at the pass mask, and
// it issues only while the queue has room for every group in flight.
module tv_wdec_decode (
    clk,
    rst_n,
    restart,
    start_ptr,
    next_end_ptr,
    next_no_bytes,
    next_taps,
    next_in_ch,
    next_out_ch,
    next_depthwise,
    active,
    pass_end,
    pass_err,
    idle,
    win_word0,
    win_word1,
    win_valid0,
    win_valid1,
    win_last0,
    win_last1,
    win_pop,
    queue_level,
    step_valid,
    step_data
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire [TV_WDEC_PTR_W-1:0] start_ptr;
  input wire [TV_WDEC_PTR_W-1:0] next_end_ptr;
  input wire next_no_bytes;
  input wire [TV_TAPS_W-1:0] next_taps;
  input wire [TV_CH_W-1:0] next_in_ch;
  input wire [TV_CH_W-1:0] next_out_ch;
  input wire next_depthwise;
  input wire active;
  output wire pass_end;
  output wire pass_err;
  output wire idle;
  input wire [TV_SLOT_WORD_W-1:0] win_word0;
  input wire [TV_SLOT_WORD_W-1:0] win_word1;
  input wire win_valid0;
  input wire win_valid1;
  input wire win_last0;
  input wire win_last1;
  output wire win_pop;
  input wire [TV_WDEC_SQ_LEVEL_W-1:0] queue_level;
  output wire step_valid;
  output reg [TV_WDEC_S_W-1:0] step_data;

  localparam integer TAP_MULT_W = TV_WDEC_MULTS * TV_WDEC_TAP_SUM_W;
  localparam integer IC_MULT_W = TV_WDEC_MULTS * TV_WDEC_IC_SUM_W;
  localparam integer QUEUE_ISSUE = TV_WDEC_SQ_SPACE - 5;

  // Pass geometry and multiple tables
  reg [TV_CH_W-1:0] out_ch;
  reg depthwise;
  reg [TAP_MULT_W-1:0] tap_mults;
  reg [IC_MULT_W-1:0] ic_mults;

  wire [TV_CH_W-1:0] next_ic_radix = next_depthwise ? {{(TV_CH_W - 1) {1'b0}}, 1'b1} : next_in_ch;
  reg [TAP_MULT_W-1:0] next_tap_mults;
  reg [IC_MULT_W-1:0] next_ic_mults;
  integer k;
  reg [TV_TAPS_W+TV_WDEC_CARRY_W-1:0] tap_product;
  reg [TV_CH_W+TV_WDEC_CARRY_W-1:0] ic_product;

  // Multiples saturate above every reachable sum
  always @(*) begin
    for (k = 1; k <= TV_WDEC_MULTS; k = k + 1) begin
      tap_product = next_taps * k[TV_WDEC_CARRY_W-1:0];
      ic_product = next_ic_radix * k[TV_WDEC_CARRY_W-1:0];
      next_tap_mults[(k-1)*TV_WDEC_TAP_SUM_W+:TV_WDEC_TAP_SUM_W] =
          (tap_product >= (1 << TV_WDEC_TAP_SUM_W)) ? {TV_WDEC_TAP_SUM_W{1'b1}} :
          tap_product[TV_WDEC_TAP_SUM_W-1:0];
      next_ic_mults[(k-1)*TV_WDEC_IC_SUM_W+:TV_WDEC_IC_SUM_W] =
          (ic_product >= (1 << TV_WDEC_IC_SUM_W)) ? {TV_WDEC_IC_SUM_W{1'b1}} :
          ic_product[TV_WDEC_IC_SUM_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ch    <= {TV_CH_W{1'b0}};
      depthwise <= 1'b0;
      tap_mults <= {TAP_MULT_W{1'b1}};
      ic_mults  <= {IC_MULT_W{1'b1}};
    end else if (restart) begin
      out_ch    <= next_out_ch;
      depthwise <= next_depthwise;
      tap_mults <= next_tap_mults;
      ic_mults  <= next_ic_mults;
    end
  end

  // Window bytes
  reg [TV_WDEC_PTR_W-1:0] ptr;
  wire [2*TV_SLOT_WORD_W-1:0] window = {win_word1, win_word0};
  wire [TV_WDEC_PTR_W:0] ptr0 = {1'b0, ptr};
  wire [TV_WDEC_PTR_W:0] ptr1 = ptr0 + 1'b1;
  wire [TV_WDEC_PTR_W:0] ptr2 = ptr0 + {{(TV_WDEC_PTR_W - 1) {1'b0}}, 2'd2};
  wire [TV_WDEC_PTR_W:0] ptr3 = ptr0 + {{(TV_WDEC_PTR_W - 1) {1'b0}}, 2'd3};
  wire [TV_WDEC_PTR_W:0] ptr4 = ptr0 + {{(TV_WDEC_PTR_W - 2) {1'b0}}, 3'd4};
  wire [TV_WDEC_ENTRY_W-1:0] entry0 = window[{ptr0, 3'b000}+:TV_WDEC_ENTRY_W];
  wire [TV_WDEC_ENTRY_W-1:0] entry1 = window[{ptr1, 3'b000}+:TV_WDEC_ENTRY_W];
  wire [TV_WDEC_ENTRY_W-1:0] entry2 = window[{ptr2, 3'b000}+:TV_WDEC_ENTRY_W];
  wire [TV_WDEC_ENTRY_W-1:0] entry3 = window[{ptr3, 3'b000}+:TV_WDEC_ENTRY_W];
  wire [TV_WDEC_ENTRY_W-1:0] entry4 = window[{ptr4, 3'b000}+:TV_WDEC_ENTRY_W];

  // Stream end
  reg [TV_WDEC_PTR_W-1:0] end_ptr;
  reg exhausted;
  reg starved;

  // An entry exists when its byte lies at or before the stream's last byte
  function entry_present;
    input [TV_WDEC_PTR_W:0] position;
    input last0;
    input last1;
    input [TV_WDEC_PTR_W-1:0] end_byte;
    reg in_limit;
    begin
      in_limit = position[TV_WDEC_PTR_W-1:0] <= end_byte;
      if (position[TV_WDEC_PTR_W]) begin
        entry_present = !last0 && (!last1 || in_limit);
      end else begin
        entry_present = !last0 || in_limit;
      end
    end
  endfunction

  wire have0 = !exhausted && entry_present(ptr0, win_last0, win_last1, end_ptr);
  wire have1 = !exhausted && entry_present(ptr1, win_last0, win_last1, end_ptr);
  wire have2 = !exhausted && entry_present(ptr2, win_last0, win_last1, end_ptr);
  wire have3 = !exhausted && entry_present(ptr3, win_last0, win_last1, end_ptr);
  wire have4 = !exhausted && entry_present(ptr4, win_last0, win_last1, end_ptr);

  // First step
  wire escape0 = have0 && (entry0[3:0] == 4'd0) && (entry0[7:4] != 4'd0);
  wire [TV_WDEC_ENTRY_W-1:0] main_entry = escape0 ? entry1 : entry0;
  wire [TV_WDEC_ENTRY_W-1:0] next_entry = escape0 ? entry2 : entry1;
  wire main_have = escape0 ? have1 : have0;
  wire next_have = escape0 ? have2 : have1;
  wire main_weight = main_have && (main_entry[3:0] != 4'd0);
  wire main_eof = main_have && (main_entry == 8'd0);
  wire next_eof = next_have && (next_entry == 8'd0);
  wire step_missing = !main_have;
  wire [TV_WDEC_SKIP_W-1:0] escape_skip = escape0 ? {2'b00, entry0[7:4]} + 1'b1 : {TV_WDEC_SKIP_W{1'b0}};
  // A second escape counts its RUN here and its extra position through the
  // step bit, the same way a weight does, so both levels see one rule.
  wire [TV_WDEC_SKIP_W-1:0] step_skip = (main_eof || step_missing) ? escape_skip :
      escape_skip + {2'b00, main_entry[7:4]};
  wire step_eof = main_eof | next_eof;
  wire step_move = main_have && !main_eof;
  wire [1:0] step_used = 2'd1 + {1'b0, escape0} + {1'b0, !main_eof & next_eof};

  // Second step, parsed as if the first one ended without an end of filter
  wire [TV_WDEC_ENTRY_W-1:0] second0 = escape0 ? entry2 : entry1;
  wire [TV_WDEC_ENTRY_W-1:0] second1 = escape0 ? entry3 : entry2;
  wire [TV_WDEC_ENTRY_W-1:0] second2 = escape0 ? entry4 : entry3;
  wire second_have0 = escape0 ? have2 : have1;
  wire second_have1 = escape0 ? have3 : have2;
  wire second_have2 = escape0 ? have4 : have3;

  wire second_escape = second_have0 && (second0[3:0] == 4'd0) && (second0[7:4] != 4'd0);
  wire [TV_WDEC_ENTRY_W-1:0] second_main = second_escape ? second1 : second0;
  wire [TV_WDEC_ENTRY_W-1:0] second_next = second_escape ? second2 : second1;
  wire second_main_have = second_escape ? second_have1 : second_have0;
  wire second_next_have = second_escape ? second_have2 : second_have1;
  wire second_weight = second_main_have && (second_main[3:0] != 4'd0);
  wire second_main_eof = second_main_have && (second_main == 8'd0);
  wire second_next_eof = second_next_have && (second_next == 8'd0);
  wire second_missing = !second_main_have;
  wire [TV_WDEC_SKIP_W-1:0] second_escape_skip = second_escape ? {2'b00, second0[7:4]} + 1'b1 :
      {TV_WDEC_SKIP_W{1'b0}};
  wire [TV_WDEC_SKIP_W-1:0] second_skip = (second_main_eof || second_missing) ? second_escape_skip :
      second_escape_skip + {2'b00, second_main[7:4]};
  wire second_eof = second_main_eof | second_next_eof;
  wire second_move = second_main_have && !second_main_eof;
  wire [1:0] second_used = 2'd1 + {1'b0, second_escape} + {1'b0, !second_main_eof & second_next_eof};

  // Stage valids
  reg tap_valid;
  reg tap_pair;
  reg ic_valid;
  reg ic_pair;
  reg oc_valid;
  reg oc_pair;
  reg hold_valid_step;
  reg hold_end;

  // Credit against the step queue. Each of the four stages holds at most one
  // group, and each group becomes at most one queue entry.
  wire credit_ok = queue_level <= QUEUE_ISSUE[TV_WDEC_SQ_LEVEL_W-1:0];
  wire entries_ok = exhausted || (win_valid0 && ((ptr < 5'd30) || win_valid1 || win_last0));
  wire pair_fits = win_valid1 || win_last0 || (ptr < 5'd28);
  wire issue = active && !starved && entries_ok && credit_ok;
  wire pair = pair_fits && !step_missing && !step_eof;
  wire group_missing = pair ? second_missing : step_missing;
  wire [2:0] group_used = {1'b0, step_used} + (pair ? {1'b0, second_used} : 3'd0);
  wire [TV_WDEC_PTR_W:0] ptr_sum = ptr0 + {3'd0, group_used};

  assign win_pop = issue && !group_missing && ptr_sum[TV_WDEC_PTR_W];

  // Once a step has found its entry missing we issue nothing more, because
  // that step either ends the pass or follows one that does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_ptr   <= {TV_WDEC_PTR_W{1'b0}};
      exhausted <= 1'b0;
      starved   <= 1'b0;
    end else if (restart) begin
      end_ptr   <= next_end_ptr;
      exhausted <= next_no_bytes;
      starved   <= 1'b0;
    end else begin
      if (win_pop && win_last0) begin
        exhausted <= 1'b1;
      end
      if (issue && group_missing) begin
        starved <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr <= {TV_WDEC_PTR_W{1'b0}};
    end else if (restart) begin
      ptr <= start_ptr;
    end else if (issue) begin
      ptr <= ptr_sum[TV_WDEC_PTR_W-1:0];
    end
  end

  // Amounts of the group. The second step's amounts count from the position
  // before the first step, and a lone step repeats its own in both places,
  // so every stage can take its next digit from the second position.
  wire [TV_WDEC_SKIP_W-1:0] first_end = step_skip + {{(TV_WDEC_SKIP_W - 1) {1'b0}}, step_move};
  wire [TV_WDEC_SKIP_W-1:0] pair_skip = first_end + second_skip;
  wire [TV_WDEC_SKIP_W-1:0] pair_escape = first_end + second_escape_skip;

  // Step register
  reg [TV_WDEC_SKIP_W-1:0] tap_skip1;
  reg [TV_WDEC_SKIP_W-1:0] tap_escape1;
  reg tap_step1;
  reg [TV_WDEC_SKIP_W-1:0] tap_skip2;
  reg [TV_WDEC_SKIP_W-1:0] tap_escape2;
  reg tap_step2;
  reg tap_weight1;
  reg tap_weight2;
  reg [3:0] tap_value1;
  reg [3:0] tap_value2;
  reg tap_eof;
  reg tap_missing1;
  reg tap_missing2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid    <= 1'b0;
      tap_pair     <= 1'b0;
      tap_skip1    <= {TV_WDEC_SKIP_W{1'b0}};
      tap_escape1  <= {TV_WDEC_SKIP_W{1'b0}};
      tap_step1    <= 1'b0;
      tap_skip2    <= {TV_WDEC_SKIP_W{1'b0}};
      tap_escape2  <= {TV_WDEC_SKIP_W{1'b0}};
      tap_step2    <= 1'b0;
      tap_weight1  <= 1'b0;
      tap_weight2  <= 1'b0;
      tap_value1   <= 4'd0;
      tap_value2   <= 4'd0;
      tap_eof      <= 1'b0;
      tap_missing1 <= 1'b0;
      tap_missing2 <= 1'b0;
    end else begin
      tap_valid    <= issue && !pass_end;
      tap_pair     <= pair;
      tap_skip1    <= step_skip;
      tap_escape1  <= escape_skip;
      tap_step1    <= step_move;
      tap_skip2    <= pair ? pair_skip : step_skip;
      tap_escape2  <= pair ? pair_escape : escape_skip;
      tap_step2    <= pair ? second_move : step_move;
      tap_weight1  <= main_weight;
      tap_weight2  <= pair && second_weight;
      tap_value1   <= main_entry[3:0];
      tap_value2   <= second_main[3:0];
      tap_eof      <= pair ? second_eof : step_eof;
      tap_missing1 <= step_missing;
      tap_missing2 <= pair && second_missing;
    end
  end

  // Tap level
  wire [TV_TAPS_W-1:0] tap_a1_digit;
  wire [TV_WDEC_SKIP_W-1:0] tap_a1_carry;
  wire tap_b1_inc;
  wire [TV_WDEC_SKIP_W-1:0] tap_e1_carry;
  wire [TV_TAPS_W-1:0] tap_a2_digit;
  wire [TV_WDEC_SKIP_W-1:0] tap_a2_carry;
  wire tap_b2_inc;
  wire [TV_WDEC_SKIP_W-1:0] tap_e2_carry;

  tv_wdec_digit #(
      .DIGIT_W(TV_TAPS_W),
      .SUM_W  (TV_WDEC_TAP_SUM_W)
  ) u_tap (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .valid    (tap_valid),
      .eof      (tap_eof),
      .skip1    (tap_skip1),
      .escape1  (tap_escape1),
      .step1    (tap_step1),
      .skip2    (tap_skip2),
      .escape2  (tap_escape2),
      .step2    (tap_step2),
      .multiples(tap_mults),
      .a1_digit (tap_a1_digit),
      .a1_carry (tap_a1_carry),
      .b1_inc   (tap_b1_inc),
      .e1_carry (tap_e1_carry),
      .a2_digit (tap_a2_digit),
      .a2_carry (tap_a2_carry),
      .b2_inc   (tap_b2_inc),
      .e2_carry (tap_e2_carry)
  );

  reg [TV_TAPS_W-1:0] ic_tap1;
  reg [TV_TAPS_W-1:0] ic_tap2;
  reg [TV_WDEC_SKIP_W-1:0] ic_skip1;
  reg [TV_WDEC_SKIP_W-1:0] ic_escape1;
  reg ic_step1;
  reg [TV_WDEC_SKIP_W-1:0] ic_skip2;
  reg [TV_WDEC_SKIP_W-1:0] ic_escape2;
  reg ic_step2;
  reg ic_weight1;
  reg ic_weight2;
  reg [3:0] ic_value1;
  reg [3:0] ic_value2;
  reg ic_eof;
  reg ic_missing1;
  reg ic_missing2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid    <= 1'b0;
      ic_pair     <= 1'b0;
      ic_tap1     <= {TV_TAPS_W{1'b0}};
      ic_tap2     <= {TV_TAPS_W{1'b0}};
      ic_skip1    <= {TV_WDEC_SKIP_W{1'b0}};
      ic_escape1  <= {TV_WDEC_SKIP_W{1'b0}};
      ic_step1    <= 1'b0;
      ic_skip2    <= {TV_WDEC_SKIP_W{1'b0}};
      ic_escape2  <= {TV_WDEC_SKIP_W{1'b0}};
      ic_step2    <= 1'b0;
      ic_weight1  <= 1'b0;
      ic_weight2  <= 1'b0;
      ic_value1   <= 4'd0;
      ic_value2   <= 4'd0;
      ic_eof      <= 1'b0;
      ic_missing1 <= 1'b0;
      ic_missing2 <= 1'b0;
    end else begin
      ic_valid    <= tap_valid && !pass_end;
      ic_pair     <= tap_pair;
      ic_tap1     <= tap_a1_digit;
      ic_tap2     <= tap_a2_digit;
      ic_skip1    <= tap_a1_carry;
      ic_escape1  <= tap_e1_carry;
      ic_step1    <= tap_b1_inc;
      ic_skip2    <= tap_a2_carry;
      ic_escape2  <= tap_e2_carry;
      ic_step2    <= tap_b2_inc;
      ic_weight1  <= tap_weight1;
      ic_weight2  <= tap_weight2;
      ic_value1   <= tap_value1;
      ic_value2   <= tap_value2;
      ic_eof      <= tap_eof;
      ic_missing1 <= tap_missing1;
      ic_missing2 <= tap_missing2;
    end
  end

  // Input channel level
  wire [TV_CH_IDX_W-1:0] ic_a1_digit;
  wire [TV_WDEC_SKIP_W-1:0] ic_a1_carry;
  wire ic_b1_inc;
  wire [TV_WDEC_SKIP_W-1:0] ic_e1_carry;
  wire [TV_CH_IDX_W-1:0] ic_a2_digit;
  wire [TV_WDEC_SKIP_W-1:0] ic_a2_carry;
  wire ic_b2_inc;
  wire [TV_WDEC_SKIP_W-1:0] ic_e2_carry;

  tv_wdec_digit #(
      .DIGIT_W(TV_CH_IDX_W),
      .SUM_W  (TV_WDEC_IC_SUM_W)
  ) u_ic (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .valid    (ic_valid),
      .eof      (ic_eof),
      .skip1    (ic_skip1),
      .escape1  (ic_escape1),
      .step1    (ic_step1),
      .skip2    (ic_skip2),
      .escape2  (ic_escape2),
      .step2    (ic_step2),
      .multiples(ic_mults),
      .a1_digit (ic_a1_digit),
      .a1_carry (ic_a1_carry),
      .b1_inc   (ic_b1_inc),
      .e1_carry (ic_e1_carry),
      .a2_digit (ic_a2_digit),
      .a2_carry (ic_a2_carry),
      .b2_inc   (ic_b2_inc),
      .e2_carry (ic_e2_carry)
  );

  reg [TV_TAPS_W-1:0] oc_tap1;
  reg [TV_TAPS_W-1:0] oc_tap2;
  reg [TV_CH_IDX_W-1:0] oc_ic1;
  reg [TV_CH_IDX_W-1:0] oc_ic2;
  reg [TV_WDEC_SKIP_W-1:0] oc_skip1;
  reg [TV_WDEC_SKIP_W-1:0] oc_escape1;
  reg oc_step1;
  reg [TV_WDEC_SKIP_W-1:0] oc_skip2;
  reg [TV_WDEC_SKIP_W-1:0] oc_escape2;
  reg oc_step2;
  // Named without its step number for the bound cover checker
  reg oc_weight;
  reg oc_weight2;
  reg [3:0] oc_value1;
  reg [3:0] oc_value2;
  reg oc_eof;
  reg oc_missing1;
  reg oc_missing2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_valid    <= 1'b0;
      oc_pair     <= 1'b0;
      oc_tap1     <= {TV_TAPS_W{1'b0}};
      oc_tap2     <= {TV_TAPS_W{1'b0}};
      oc_ic1      <= {TV_CH_IDX_W{1'b0}};
      oc_ic2      <= {TV_CH_IDX_W{1'b0}};
      oc_skip1    <= {TV_WDEC_SKIP_W{1'b0}};
      oc_escape1  <= {TV_WDEC_SKIP_W{1'b0}};
      oc_step1    <= 1'b0;
      oc_skip2    <= {TV_WDEC_SKIP_W{1'b0}};
      oc_escape2  <= {TV_WDEC_SKIP_W{1'b0}};
      oc_step2    <= 1'b0;
      oc_weight   <= 1'b0;
      oc_weight2  <= 1'b0;
      oc_value1   <= 4'd0;
      oc_value2   <= 4'd0;
      oc_eof      <= 1'b0;
      oc_missing1 <= 1'b0;
      oc_missing2 <= 1'b0;
    end else begin
      oc_valid    <= ic_valid && !pass_end;
      oc_pair     <= ic_pair;
      oc_tap1     <= ic_tap1;
      oc_tap2     <= ic_tap2;
      oc_ic1      <= ic_a1_digit;
      oc_ic2      <= ic_a2_digit;
      oc_skip1    <= ic_a1_carry;
      oc_escape1  <= ic_e1_carry;
      oc_step1    <= ic_b1_inc;
      oc_skip2    <= ic_a2_carry;
      oc_escape2  <= ic_e2_carry;
      oc_step2    <= ic_b2_inc;
      oc_weight   <= ic_weight1;
      oc_weight2  <= ic_weight2;
      oc_value1   <= ic_value1;
      oc_value2   <= ic_value2;
      oc_eof      <= ic_eof;
      oc_missing1 <= ic_missing1;
      oc_missing2 <= ic_missing2;
    end
  end

  // Output channel level and pass end
  reg [TV_WDEC_OC_W-1:0] oc_digit;
  wire [TV_WDEC_OC_W-1:0] oc_limit = {{(TV_WDEC_OC_W - TV_CH_W) {1'b0}}, out_ch};
  wire [TV_WDEC_OC_W-1:0] oc_a1 = oc_digit + {{(TV_WDEC_OC_W - TV_WDEC_SKIP_W) {1'b0}}, oc_skip1};
  wire [TV_WDEC_OC_W-1:0] oc_b1 = oc_a1 + {{(TV_WDEC_OC_W - 1) {1'b0}}, oc_step1};
  wire [TV_WDEC_OC_W-1:0] oc_e1 = oc_digit + {{(TV_WDEC_OC_W - TV_WDEC_SKIP_W) {1'b0}}, oc_escape1};
  wire [TV_WDEC_OC_W-1:0] oc_a2 = oc_digit + {{(TV_WDEC_OC_W - TV_WDEC_SKIP_W) {1'b0}}, oc_skip2};
  wire [TV_WDEC_OC_W-1:0] oc_b2 = oc_a2 + {{(TV_WDEC_OC_W - 1) {1'b0}}, oc_step2};
  wire [TV_WDEC_OC_W-1:0] oc_e2 = oc_digit + {{(TV_WDEC_OC_W - TV_WDEC_SKIP_W) {1'b0}}, oc_escape2};
  wire [TV_WDEC_OC_W-1:0] oc_next = oc_b2 + {{(TV_WDEC_OC_W - 1) {1'b0}}, oc_eof};

  // A lone step repeats its amounts in the second position, so its end is
  // oc_next. A paired first step never holds an end of filter.
  wire first_over = oc_pair ? (oc_b1 >= oc_limit) : (oc_next >= oc_limit);
  wire first_stop = first_over || oc_missing1;
  wire first_err = (oc_missing1 && !first_over) || (oc_weight && (oc_a1 >= oc_limit) && (oc_e1 < oc_limit));
  wire second_over = oc_next >= oc_limit;
  wire second_stop = second_over || oc_missing2;
  wire second_err = (oc_missing2 && !second_over) ||
      (oc_weight2 && (oc_a2 >= oc_limit) && (oc_e2 < oc_limit));
  wire second_taken = oc_pair && !first_stop;

  assign pass_end = oc_valid && (first_stop || (second_taken && second_stop));
  assign pass_err = oc_valid && (first_err || (second_taken && second_err));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_digit <= {TV_WDEC_OC_W{1'b0}};
    end else if (restart) begin
      oc_digit <= {TV_WDEC_OC_W{1'b0}};
    end else if (oc_valid) begin
      oc_digit <= oc_next;
    end
  end

  // Channel of the drop test, the filter's own for depthwise
  wire [TV_CH_IDX_W-1:0] oc_channel1 = depthwise ? oc_a1[TV_CH_IDX_W-1:0] : oc_ic1;
  wire [TV_CH_IDX_W-1:0] oc_channel2 = depthwise ? oc_a2[TV_CH_IDX_W-1:0] : oc_ic2;

  // Decoded weights
  reg hold_weight1;
  reg hold_weight2;
  reg hold_err;
  reg [3:0] hold_value1;
  reg [3:0] hold_value2;
  reg [TV_CH_IDX_W-1:0] hold_oc1;
  reg [TV_CH_IDX_W-1:0] hold_oc2;
  reg [TV_CH_IDX_W-1:0] hold_ic1;
  reg [TV_CH_IDX_W-1:0] hold_ic2;
  reg [TV_TAPS_W-1:0] hold_tap1;
  reg [TV_TAPS_W-1:0] hold_tap2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_step <= 1'b0;
      hold_weight1    <= 1'b0;
      hold_weight2    <= 1'b0;
      hold_end        <= 1'b0;
      hold_err        <= 1'b0;
      hold_value1     <= 4'd0;
      hold_value2     <= 4'd0;
      hold_oc1        <= {TV_CH_IDX_W{1'b0}};
      hold_oc2        <= {TV_CH_IDX_W{1'b0}};
      hold_ic1        <= {TV_CH_IDX_W{1'b0}};
      hold_ic2        <= {TV_CH_IDX_W{1'b0}};
      hold_tap1       <= {TV_TAPS_W{1'b0}};
      hold_tap2       <= {TV_TAPS_W{1'b0}};
    end else begin
      hold_valid_step <= oc_valid;
      hold_weight1    <= oc_valid && oc_weight && (oc_a1 < oc_limit);
      hold_weight2    <= oc_valid && second_taken && oc_weight2 && (oc_a2 < oc_limit);
      hold_end        <= pass_end;
      hold_err        <= pass_err;
      hold_value1     <= oc_value1;
      hold_value2     <= oc_value2;
      hold_oc1        <= oc_a1[TV_CH_IDX_W-1:0];
      hold_oc2        <= oc_a2[TV_CH_IDX_W-1:0];
      hold_ic1        <= oc_channel1;
      hold_ic2        <= oc_channel2;
      hold_tap1       <= oc_tap1;
      hold_tap2       <= oc_tap2;
    end
  end

  // Step for the queue. A group that neither places a weight nor ends the
  // pass leaves nothing.
  assign step_valid = hold_valid_step && (hold_weight1 || hold_weight2 || hold_end);

  always @(*) begin
    step_data = {TV_WDEC_S_W{1'b0}};
    step_data[TV_WDEC_S_WEIGHT1] = hold_weight1;
    step_data[TV_WDEC_S_WEIGHT2] = hold_weight2;
    step_data[TV_WDEC_S_END] = hold_end;
    step_data[TV_WDEC_S_ERR] = hold_err;
    step_data[TV_WDEC_S_VALUE1+:4] = hold_value1;
    step_data[TV_WDEC_S_VALUE2+:4] = hold_value2;
    step_data[TV_WDEC_S_OC1+:TV_CH_IDX_W] = hold_oc1;
    step_data[TV_WDEC_S_OC2+:TV_CH_IDX_W] = hold_oc2;
    step_data[TV_WDEC_S_IC1+:TV_CH_IDX_W] = hold_ic1;
    step_data[TV_WDEC_S_IC2+:TV_CH_IDX_W] = hold_ic2;
    step_data[TV_WDEC_S_TAP1+:TV_TAPS_W] = hold_tap1;
    step_data[TV_WDEC_S_TAP2+:TV_TAPS_W] = hold_tap2;
  end

  assign idle = !tap_valid && !ic_valid && !oc_valid && !hold_valid_step;

endmodule
