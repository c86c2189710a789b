// Bound checker for tv_act
module tv_act_sva #(
    parameter int WORDS = 768
) (
    input logic             clk,
    input logic             rst_n,
    input logic             loop_rd_valid,
    input logic             act_rd_ready,
    input logic             loop_rd_buf,
    input logic [      9:0] loop_rd_word,
    input logic [      5:0] loop_rd_offset,
    input logic [     63:0] loop_rd_mask,
    input logic             loop_rd_bcast,
    input logic [    289:0] loop_rd_tag,
    input logic             col_stall,
    input logic             act_out_valid,
    input logic [    511:0] act_out_data,
    input logic [    289:0] act_out_tag,
    input logic             post_wr_valid,
    input logic             post_wr_buf,
    input logic [      9:0] post_wr_word,
    input logic [    511:0] post_wr_data,
    input logic             sched_copy_wr_valid,
    input logic [      9:0] sched_copy_wr_word,
    input logic [    511:0] sched_copy_wr_data,
    input logic [WORDS-1:0] zero_flags0,
    input logic [WORDS-1:0] zero_flags1,
    input logic             loop_zf_buf,
    input logic [      9:0] loop_zf_word,
    input logic [     63:0] act_zf_flags,
    input logic             loop_zb_valid,
    input logic             act_zb_ready,
    input logic             loop_zb_buf,
    input logic [      9:0] loop_zb_word,
    input logic             act_zb_valid,
    input logic [     63:0] act_zb_zero,
    input logic [    255:0] act_zb_bits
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

  wire rd_fire = loop_rd_valid && act_rd_ready;
  wire wr_any = post_wr_valid || sched_copy_wr_valid;
  wire wr_buf = sched_copy_wr_valid ? 1'b0 : post_wr_buf;

  // Write ports
  a_copy_post_exclusive :
  assert property (!(post_wr_valid && sched_copy_wr_valid));

  a_write_blocks_read :
  assert property (wr_any && (wr_buf == loop_rd_buf) |-> !act_rd_ready);

  a_stall_blocks_read :
  assert property (col_stall |-> !act_rd_ready);

  // Read request held until taken
  a_request_stable :
  assert property (loop_rd_valid && !act_rd_ready |=> loop_rd_valid && $stable(
      loop_rd_buf
  ) && $stable(
      loop_rd_word
  ) && $stable(
      loop_rd_offset
  ) && $stable(
      loop_rd_mask
  ) && $stable(
      loop_rd_bcast
  ) && $stable(
      loop_rd_tag
  ));

  // Output frozen under stall
  a_output_frozen :
  assert property (act_out_valid && col_stall |=> act_out_valid && $stable(
      act_out_data
  ) && $stable(
      act_out_tag
  ));

  // Fixed latency of four advancing cycles
  a_latency :
  assert property (rd_fire ##1 (!col_stall) [* 3] |=> act_out_valid);

  // Zero flags. A write above the last word lands on the last row of its bank.
  localparam int LAST = WORDS - 1;
  localparam int INDEX_W = $clog2(WORDS);

  wire [  9:0] wr_word = sched_copy_wr_valid ? sched_copy_wr_word : post_wr_word;
  wire [511:0] wr_data = sched_copy_wr_valid ? sched_copy_wr_data : post_wr_data;
  wire [  9:0] wr_top_word = 10'(LAST - 1 + int'(wr_word[0]));
  wire [  9:0] wr_flag_word = (int'(wr_word) > LAST) ? wr_top_word : wr_word;
  wire         wr_zero = wr_data == '0;

  function automatic logic flag_of(input logic buffer, input int word);
    return buffer ? zero_flags1[INDEX_W'(word)] : zero_flags0[INDEX_W'(word)];
  endfunction

  // Last write, checked against its flag after the edge
  logic       wr_last;
  logic       wr_last_buf;
  logic [9:0] wr_last_word;
  logic       wr_last_zero;
  always_ff @(posedge clk) begin
    wr_last      <= wr_any;
    wr_last_buf  <= wr_buf;
    wr_last_word <= wr_flag_word;
    wr_last_zero <= wr_zero;
  end

  a_flag_follows_write :
  assert property (wr_last |-> flag_of(wr_last_buf, int'(wr_last_word)) == wr_last_zero);

  // Reference flags and words from the writes alone. A word's contents
  // survive reset, but we compare them only after a write since reset.
  logic [WORDS-1:0] flags_ref0;
  logic [WORDS-1:0] flags_ref1;
  logic [WORDS-1:0] written0;
  logic [WORDS-1:0] written1;
  logic [511:0] words_ref[2][WORDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_ref0 <= '0;
      flags_ref1 <= '0;
      written0   <= '0;
      written1   <= '0;
    end else if (wr_any) begin
      if (wr_buf) begin
        flags_ref1[INDEX_W'(wr_flag_word)] <= wr_zero;
        written1[INDEX_W'(wr_flag_word)]   <= 1'b1;
      end else begin
        flags_ref0[INDEX_W'(wr_flag_word)] <= wr_zero;
        written0[INDEX_W'(wr_flag_word)]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_any) words_ref[wr_buf][INDEX_W'(wr_flag_word)] <= wr_data;
  end

  // Every flag is that of its word's last write, and nothing else moves it
  a_flags_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_flags0 == flags_ref0 && zero_flags1 == flags_ref1);

  // Checked while reset is asserted, so without the default disable
  wire reset_state = zero_flags0 == '0 && zero_flags1 == '0 && act_zf_flags == '0 && !act_zb_valid;

  a_reset_clears :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> reset_state);

  // Flag window, from the flags before the edge
  logic [63:0] window;
  int          window_word;
  always_comb begin
    for (int k = 0; k < 64; k++) begin
      window_word = int'(loop_zf_word) + k;
      window[k]   = window_word <= LAST && flag_of(loop_zf_buf, window_word);
    end
  end

  a_flag_window :
  assert property (act_zf_flags == $past(window));

  // Byte-zero reads
  wire zb_fire = loop_zb_valid && act_zb_ready;

  a_zb_ready :
  assert property (act_zb_ready == !(rd_fire || (wr_any && (wr_buf == loop_zb_buf))));

  a_zb_latency :
  assert property (zb_fire |-> ##3 act_zb_valid);

  a_zb_no_extra :
  assert property (act_zb_valid |-> $past(zb_fire, 3));

  // A byte-zero read returns the word as last written, and all its bytes
  // are zero exactly when its flag was set at the request
  wire [9:0] zb_top_word = 10'(LAST - 1 + int'(loop_zb_word[0]));
  wire [9:0] zb_flag_word = (int'(loop_zb_word) > LAST) ? zb_top_word : loop_zb_word;
  wire [INDEX_W-1:0] zb_index = INDEX_W'(zb_flag_word);
  wire zb_written = loop_zb_buf ? written1[zb_index] : written0[zb_index];
  wire zb_flag = loop_zb_buf ? flags_ref1[zb_index] : flags_ref0[zb_index];
  wire [511:0] zb_word = words_ref[loop_zb_buf][zb_index];

  function automatic logic [63:0] zero_bytes(input logic [511:0] word);
    for (int j = 0; j < 64; j++) zero_bytes[j] = word[8*j+:8] == 8'd0;
  endfunction

  property p_zb_word;
    logic [511:0] word
    ;
    logic flag;
    (zb_fire && zb_written,
    word = zb_word
    ,
    flag = zb_flag
    ) |-> ##3 act_zb_zero == zero_bytes(
        word
    ) && act_zb_bits == word[255:0] && (&act_zb_zero) == flag;
  endproperty

  a_zb_word :
  assert property (p_zb_word);

  c_zb_flagged :
  cover property (zb_fire && zb_written && zb_flag);

  // The raw bits and the zero bits come from the same word
  logic [31:0] zb_bits_zero;
  always_comb begin
    for (int j = 0; j < 32; j++) zb_bits_zero[j] = act_zb_bits[8*j+:8] == 8'd0;
  end

  a_zb_bits_match :
  assert property (act_zb_valid |-> zb_bits_zero == act_zb_zero[31:0]);

  c_zb_during_stall :
  cover property (zb_fire && col_stall);
  c_window_past_end :
  cover property (int'(loop_zf_word) + 63 > LAST);

  c_read_under_write :
  cover property (loop_rd_valid && wr_any && (wr_buf != loop_rd_buf) && rd_fire);
  c_broadcast :
  cover property (rd_fire && loop_rd_bcast);

endmodule

bind tv_act tv_act_sva #(
    .WORDS(WORDS)
) u_tv_act_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .loop_rd_valid      (loop_rd_valid),
    .act_rd_ready       (act_rd_ready),
    .loop_rd_buf        (loop_rd_buf),
    .loop_rd_word       (loop_rd_word),
    .loop_rd_offset     (loop_rd_offset),
    .loop_rd_mask       (loop_rd_mask),
    .loop_rd_bcast      (loop_rd_bcast),
    .loop_rd_tag        (loop_rd_tag),
    .col_stall          (col_stall),
    .act_out_valid      (act_out_valid),
    .act_out_data       (act_out_data),
    .act_out_tag        (act_out_tag),
    .post_wr_valid      (post_wr_valid),
    .post_wr_buf        (post_wr_buf),
    .post_wr_word       (post_wr_word),
    .post_wr_data       (post_wr_data),
    .sched_copy_wr_valid(sched_copy_wr_valid),
    .sched_copy_wr_word (sched_copy_wr_word),
    .sched_copy_wr_data (sched_copy_wr_data),
    .zero_flags0        (zero_flags0),
    .zero_flags1        (zero_flags1),
    .loop_zf_buf        (loop_zf_buf),
    .loop_zf_word       (loop_zf_word),
    .act_zf_flags       (act_zf_flags),
    .loop_zb_valid      (loop_zb_valid),
    .act_zb_ready       (act_zb_ready),
    .loop_zb_buf        (loop_zb_buf),
    .loop_zb_word       (loop_zb_word),
    .act_zb_valid       (act_zb_valid),
    .act_zb_zero        (act_zb_zero),
    .act_zb_bits        (act_zb_bits)
);
