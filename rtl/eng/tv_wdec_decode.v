// Run-length decoder of the sparse weight stream.
// Each step takes one optional escape, one main entry and one optional
// end-of-filter from the word window and moves the position by at most 31
// plus one. The position is kept as tap, input channel and output channel
// digits, each updated by its own pipeline stage, and a last stage holds one
// weight back until the next one shows whether it closes its filter, after
// dropping the weights of dead input channels. A step that runs out of stream
// bytes, or a weight that lands past the last filter, closes the pass with the
// error flag on its end-of-pass entry.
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
    dead,
    active,
    pass_end,
    idle,
    win_word0,
    win_word1,
    win_valid0,
    win_valid1,
    win_last0,
    win_last1,
    win_pop,
    fifo_level,
    push_valid,
    push_data,
    drop_report,
    drop_count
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
  input wire [TV_CH_MAX-1:0] dead;
  input wire active;
  output wire pass_end;
  output wire idle;
  input wire [TV_SLOT_WORD_W-1:0] win_word0;
  input wire [TV_SLOT_WORD_W-1:0] win_word1;
  input wire win_valid0;
  input wire win_valid1;
  input wire win_last0;
  input wire win_last1;
  output wire win_pop;
  input wire [TV_WDEC_TFIFO_ADDR_W:0] fifo_level;
  output wire push_valid;
  output wire [TV_WDEC_E_W-1:0] push_data;
  output wire drop_report;
  output wire [TV_DROP_COUNT_W-1:0] drop_count;

  localparam integer TAP_MULT_W = TV_WDEC_MULTS * TV_WDEC_TAP_SUM_W;
  localparam integer IC_MULT_W = TV_WDEC_MULTS * TV_WDEC_IC_SUM_W;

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

  // Step parse
  reg [TV_WDEC_PTR_W-1:0] ptr;
  wire [2*TV_SLOT_WORD_W-1:0] window = {win_word1, win_word0};
  wire [TV_WDEC_PTR_W:0] ptr0 = {1'b0, ptr};
  wire [TV_WDEC_PTR_W:0] ptr1 = ptr0 + 1'b1;
  wire [TV_WDEC_PTR_W:0] ptr2 = ptr0 + {{(TV_WDEC_PTR_W - 1) {1'b0}}, 2'd2};
  wire [TV_WDEC_ENTRY_W-1:0] entry0 = window[{ptr0, 3'b000}+:TV_WDEC_ENTRY_W];
  wire [TV_WDEC_ENTRY_W-1:0] entry1 = window[{ptr1, 3'b000}+:TV_WDEC_ENTRY_W];
  wire [TV_WDEC_ENTRY_W-1:0] entry2 = window[{ptr2, 3'b000}+:TV_WDEC_ENTRY_W];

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

  wire escape0 = have0 && (entry0[3:0] == 4'd0) && (entry0[7:4] != 4'd0);
  wire [TV_WDEC_ENTRY_W-1:0] main_entry = escape0 ? entry1 : entry0;
  wire [TV_WDEC_ENTRY_W-1:0] next_entry = escape0 ? entry2 : entry1;
  wire main_have = escape0 ? have1 : have0;
  wire next_have = escape0 ? have2 : have1;
  wire main_weight = main_have && (main_entry[3:0] != 4'd0);
  wire main_eof = main_have && (main_entry == 8'd0);
  wire next_eof = next_have && (next_entry == 8'd0);
  wire step_missing = !main_have;
  wire [TV_WDEC_SKIP_W-1:0] escape_skip = escape0 ? {1'b0, entry0[7:4]} + 1'b1 : {TV_WDEC_SKIP_W{1'b0}};
  // A second escape counts its RUN here and its extra position through the
  // step bit, the same way a weight does, so both levels see one rule.
  wire [TV_WDEC_SKIP_W-1:0] step_skip = (main_eof || step_missing) ? escape_skip :
      escape_skip + {1'b0, main_entry[7:4]};
  wire step_eof = main_eof | next_eof;
  wire [1:0] step_used = 2'd1 + {1'b0, escape0} + {1'b0, !main_eof & next_eof};

  // Stage valids and credit count against the weight FIFO
  reg tap_valid;
  reg ic_valid;
  reg oc_valid;
  reg hold_valid_step;

  // Every step in flight may still push one entry, and the margin of two
  // covers the held weight (or a lone end-of-pass) plus the step we issue now.
  wire [2:0] steps_in_flight = {2'b00, tap_valid} + {2'b00, ic_valid} + {2'b00, oc_valid} + {2'b00, hold_valid_step};
  wire [TV_WDEC_TFIFO_ADDR_W+1:0] credit_used =
      {1'b0, fifo_level} + {{(TV_WDEC_TFIFO_ADDR_W - 2) {1'b0}}, steps_in_flight} +
      {{TV_WDEC_TFIFO_ADDR_W{1'b0}}, 2'd2};
  wire credit_ok = credit_used <= TV_WDEC_TFIFO_DEPTH[TV_WDEC_TFIFO_ADDR_W+1:0];
  wire entries_ok = exhausted || (win_valid0 && ((ptr < 5'd30) || win_valid1 || win_last0));
  wire issue = active && !starved && entries_ok && credit_ok;
  wire [TV_WDEC_PTR_W:0] ptr_sum = ptr0 + {4'd0, step_used};

  assign win_pop = issue && !step_missing && ptr_sum[TV_WDEC_PTR_W];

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
      if (issue && step_missing) begin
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

  // Step register
  reg [TV_WDEC_SKIP_W-1:0] tap_skip;
  reg [TV_WDEC_SKIP_W-1:0] tap_escape;
  reg tap_step;
  reg tap_weight;
  reg [3:0] tap_value;
  reg tap_eof;
  reg tap_missing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid   <= 1'b0;
      tap_skip    <= {TV_WDEC_SKIP_W{1'b0}};
      tap_escape  <= {TV_WDEC_SKIP_W{1'b0}};
      tap_step    <= 1'b0;
      tap_weight  <= 1'b0;
      tap_value   <= 4'd0;
      tap_eof     <= 1'b0;
      tap_missing <= 1'b0;
    end else begin
      tap_valid   <= issue && !pass_end;
      tap_skip    <= step_skip;
      tap_escape  <= escape_skip;
      tap_step    <= main_have && !main_eof;
      tap_weight  <= main_weight;
      tap_value   <= main_entry[3:0];
      tap_eof     <= step_eof;
      tap_missing <= step_missing;
    end
  end

  // Tap level
  reg [TV_TAPS_W-1:0] tap_digit;
  wire [TV_TAPS_W-1:0] tap_a_digit;
  wire [TV_WDEC_SKIP_W-1:0] tap_a_carry;
  wire [TV_TAPS_W-1:0] tap_b_digit;
  wire tap_b_inc;

  tv_wdec_radix #(
      .DIGIT_W(TV_TAPS_W),
      .SUM_W  (TV_WDEC_TAP_SUM_W)
  ) u_tap (
      .digit    (tap_digit),
      .amount   (tap_skip),
      .step     (tap_step),
      .multiples(tap_mults),
      .a_digit  (tap_a_digit),
      .a_carry  (tap_a_carry),
      .b_digit  (tap_b_digit),
      .b_inc    (tap_b_inc)
  );

  // The position after the escape alone tells a weight past the last filter
  // (an error) from an escape that already ended the pass, so it gets its own
  // carry chain beside the weight position.
  wire [TV_TAPS_W-1:0] unused_tap_e_digit;
  wire [TV_WDEC_SKIP_W-1:0] tap_e_carry;
  wire [TV_TAPS_W-1:0] unused_tap_e_next;
  wire unused_tap_e_inc;

  tv_wdec_radix #(
      .DIGIT_W(TV_TAPS_W),
      .SUM_W  (TV_WDEC_TAP_SUM_W)
  ) u_tap_escape (
      .digit    (tap_digit),
      .amount   (tap_escape),
      .step     (1'b0),
      .multiples(tap_mults),
      .a_digit  (unused_tap_e_digit),
      .a_carry  (tap_e_carry),
      .b_digit  (unused_tap_e_next),
      .b_inc    (unused_tap_e_inc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_digit <= {TV_TAPS_W{1'b0}};
    end else if (restart) begin
      tap_digit <= {TV_TAPS_W{1'b0}};
    end else if (tap_valid) begin
      tap_digit <= tap_eof ? {TV_TAPS_W{1'b0}} : tap_b_digit;
    end
  end

  reg [TV_TAPS_W-1:0] ic_tap;
  reg [TV_WDEC_SKIP_W-1:0] ic_skip;
  reg [TV_WDEC_SKIP_W-1:0] ic_escape;
  reg ic_step;
  reg ic_weight;
  reg [3:0] ic_value;
  reg ic_eof;
  reg ic_missing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid   <= 1'b0;
      ic_tap     <= {TV_TAPS_W{1'b0}};
      ic_skip    <= {TV_WDEC_SKIP_W{1'b0}};
      ic_escape  <= {TV_WDEC_SKIP_W{1'b0}};
      ic_step    <= 1'b0;
      ic_weight  <= 1'b0;
      ic_value   <= 4'd0;
      ic_eof     <= 1'b0;
      ic_missing <= 1'b0;
    end else begin
      ic_valid   <= tap_valid && !pass_end;
      ic_tap     <= tap_a_digit;
      ic_skip    <= tap_a_carry;
      ic_escape  <= tap_e_carry;
      ic_step    <= tap_b_inc;
      ic_weight  <= tap_weight;
      ic_value   <= tap_value;
      ic_eof     <= tap_eof;
      ic_missing <= tap_missing;
    end
  end

  // Input channel level
  reg [TV_CH_IDX_W-1:0] ic_digit;
  wire [TV_CH_IDX_W-1:0] ic_a_digit;
  wire [TV_WDEC_SKIP_W-1:0] ic_a_carry;
  wire [TV_CH_IDX_W-1:0] ic_b_digit;
  wire ic_b_inc;

  tv_wdec_radix #(
      .DIGIT_W(TV_CH_IDX_W),
      .SUM_W  (TV_WDEC_IC_SUM_W)
  ) u_ic (
      .digit    (ic_digit),
      .amount   (ic_skip),
      .step     (ic_step),
      .multiples(ic_mults),
      .a_digit  (ic_a_digit),
      .a_carry  (ic_a_carry),
      .b_digit  (ic_b_digit),
      .b_inc    (ic_b_inc)
  );

  wire [TV_CH_IDX_W-1:0] unused_ic_e_digit;
  wire [TV_WDEC_SKIP_W-1:0] ic_e_carry;
  wire [TV_CH_IDX_W-1:0] unused_ic_e_next;
  wire unused_ic_e_inc;

  tv_wdec_radix #(
      .DIGIT_W(TV_CH_IDX_W),
      .SUM_W  (TV_WDEC_IC_SUM_W)
  ) u_ic_escape (
      .digit    (ic_digit),
      .amount   (ic_escape),
      .step     (1'b0),
      .multiples(ic_mults),
      .a_digit  (unused_ic_e_digit),
      .a_carry  (ic_e_carry),
      .b_digit  (unused_ic_e_next),
      .b_inc    (unused_ic_e_inc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_digit <= {TV_CH_IDX_W{1'b0}};
    end else if (restart) begin
      ic_digit <= {TV_CH_IDX_W{1'b0}};
    end else if (ic_valid) begin
      ic_digit <= ic_eof ? {TV_CH_IDX_W{1'b0}} : ic_b_digit;
    end
  end

  reg [TV_TAPS_W-1:0] oc_tap;
  reg [TV_CH_IDX_W-1:0] oc_ic;
  reg [TV_WDEC_SKIP_W-1:0] oc_skip;
  reg [TV_WDEC_SKIP_W-1:0] oc_escape;
  reg oc_step;
  reg oc_weight;
  reg [3:0] oc_value;
  reg oc_eof;
  reg oc_missing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_valid   <= 1'b0;
      oc_tap     <= {TV_TAPS_W{1'b0}};
      oc_ic      <= {TV_CH_IDX_W{1'b0}};
      oc_skip    <= {TV_WDEC_SKIP_W{1'b0}};
      oc_escape  <= {TV_WDEC_SKIP_W{1'b0}};
      oc_step    <= 1'b0;
      oc_weight  <= 1'b0;
      oc_value   <= 4'd0;
      oc_eof     <= 1'b0;
      oc_missing <= 1'b0;
    end else begin
      oc_valid   <= ic_valid && !pass_end;
      oc_tap     <= ic_tap;
      oc_ic      <= ic_a_digit;
      oc_skip    <= ic_a_carry;
      oc_escape  <= ic_e_carry;
      oc_step    <= ic_b_inc;
      oc_weight  <= ic_weight;
      oc_value   <= ic_value;
      oc_eof     <= ic_eof;
      oc_missing <= ic_missing;
    end
  end

  // Output channel level and pass end
  reg [TV_WDEC_OC_W-1:0] oc_digit;
  wire [TV_WDEC_OC_W-1:0] oc_a = oc_digit + {{(TV_WDEC_OC_W - TV_WDEC_SKIP_W) {1'b0}}, oc_skip};
  wire [TV_WDEC_OC_W-1:0] oc_b = oc_a + {{(TV_WDEC_OC_W - 1) {1'b0}}, oc_step};
  wire [TV_WDEC_OC_W-1:0] oc_next = oc_b + {{(TV_WDEC_OC_W - 1) {1'b0}}, oc_eof};
  wire [TV_WDEC_OC_W-1:0] oc_limit = {{(TV_WDEC_OC_W - TV_CH_W) {1'b0}}, out_ch};
  wire [TV_WDEC_OC_W-1:0] oc_e = oc_digit + {{(TV_WDEC_OC_W - TV_WDEC_SKIP_W) {1'b0}}, oc_escape};
  wire oc_over = oc_next >= oc_limit;
  wire weight_over = oc_weight && (oc_a >= oc_limit) && (oc_e < oc_limit);

  assign pass_end = oc_valid && (oc_over || oc_missing);
  wire pass_err = oc_valid && ((oc_missing && !oc_over) || weight_over);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_digit <= {TV_WDEC_OC_W{1'b0}};
    end else if (restart) begin
      oc_digit <= {TV_WDEC_OC_W{1'b0}};
    end else if (oc_valid) begin
      oc_digit <= oc_next;
    end
  end

  // Decoded weight
  reg hold_weight;
  reg hold_end;
  reg hold_err;
  reg [3:0] hold_value;
  reg [TV_CH_IDX_W-1:0] hold_oc;
  reg [TV_CH_IDX_W-1:0] hold_ic;
  reg [TV_TAPS_W-1:0] hold_tap;
  reg [TV_CH_W-1:0] hold_out_ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_step <= 1'b0;
      hold_weight     <= 1'b0;
      hold_end        <= 1'b0;
      hold_err        <= 1'b0;
      hold_value      <= 4'd0;
      hold_oc         <= {TV_CH_IDX_W{1'b0}};
      hold_ic         <= {TV_CH_IDX_W{1'b0}};
      hold_tap        <= {TV_TAPS_W{1'b0}};
      hold_out_ch     <= {TV_CH_W{1'b0}};
    end else begin
      hold_valid_step <= oc_valid;
      hold_weight     <= oc_valid && oc_weight && (oc_a < oc_limit);
      hold_end        <= pass_end;
      hold_err        <= pass_err;
      hold_value      <= oc_value;
      hold_oc         <= oc_a[TV_CH_IDX_W-1:0];
      hold_ic         <= depthwise ? oc_a[TV_CH_IDX_W-1:0] : oc_ic;
      hold_tap        <= oc_tap;
      hold_out_ch     <= out_ch;
    end
  end

  // Drop stage and held weight
  wire drop_busy;

  tv_wdec_drop u_drop (
      .clk            (clk),
      .rst_n          (rst_n),
      .dead           (dead),
      .hold_valid_step(hold_valid_step),
      .hold_weight    (hold_weight),
      .hold_end       (hold_end),
      .hold_err       (hold_err),
      .hold_value     (hold_value),
      .hold_oc        (hold_oc),
      .hold_ic        (hold_ic),
      .hold_tap       (hold_tap),
      .hold_out_ch    (hold_out_ch),
      .push_valid     (push_valid),
      .push_data      (push_data),
      .busy           (drop_busy),
      .report         (drop_report),
      .report_count   (drop_count)
  );

  assign idle = !tap_valid && !ic_valid && !oc_valid && !hold_valid_step && !drop_busy;

endmodule
