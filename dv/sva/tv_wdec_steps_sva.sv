// Step queue checks for tv_wdec_steps, bound to every instance
module tv_wdec_steps_sva (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [53:0] push_data,
    input logic [1:0] take,
    input logic head0_valid,
    input logic [53:0] head0_data,
    input logic head1_valid,
    input logic [53:0] head1_data,
    input logic [10:0] level,
    input logic push_to_bank,
    input logic push_taken,
    input logic [9:0] bank_wr,
    input logic [10:0] bank_count,
    input logic read_even,
    input logic read_odd,
    input logic [8:0] even_rd_addr,
    input logic [8:0] odd_rd_addr
);

  `include "tv_wdec_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  // The engine clock stops while rst_n is low, so checks wait a few edges
  // after a reset, as in the tv_wdec checker
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  localparam int SPACE = TV_WDEC_SQ_SPACE;
  localparam int BANK_DEPTH = TV_WDEC_SQ_BANK_DEPTH;
  localparam int ISSUE_LIMIT = SPACE - 5;

  // Reference queue, in push order, deep enough for the window, both banks
  // and a read in flight. Each entry remembers whether it went through a
  // bank, for the cover below.
  localparam int REF_DEPTH = 2048;
  logic [53:0] queue[REF_DEPTH];
  logic queue_banked[REF_DEPTH];
  logic [10:0] queue_head;
  logic [11:0] queue_count;

  wire [53:0] oldest0 = queue[queue_head];
  wire [53:0] oldest1 = queue[11'(queue_head+11'd1)];
  wire [11:0] visible = queue_count + 12'(push_valid);

  // Bank slots written and not yet read
  logic [BANK_DEPTH-1:0] even_full;
  logic [BANK_DEPTH-1:0] odd_full;
  wire write_even = push_to_bank && !bank_wr[0];
  wire write_odd = push_to_bank && bank_wr[0];
  wire [8:0] write_addr = bank_wr[9:1];

  logic banked_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head   <= '0;
      queue_count  <= '0;
      even_full    <= '0;
      odd_full     <= '0;
      banked_taken <= 1'b0;
    end else begin
      if (push_valid) begin
        queue[11'(queue_head+queue_count[10:0])] <= push_data;
        queue_banked[11'(queue_head+queue_count[10:0])] <= push_to_bank;
      end
      queue_head <= queue_head + 11'(take);
      queue_count <= queue_count + 12'(push_valid) - 12'(take);
      banked_taken <= (take != 2'd0 && queue_count != '0 && queue_banked[queue_head]) ||
          (take == 2'd2 && queue_count > 12'd1 && queue_banked[11'(queue_head+11'd1)]);
      if (read_even) even_full[even_rd_addr] <= 1'b0;
      if (read_odd) odd_full[odd_rd_addr] <= 1'b0;
      if (write_even) even_full[write_addr] <= 1'b1;
      if (write_odd) odd_full[write_addr] <= 1'b1;
    end
  end

  // Heads are the two oldest entries, the new step itself when the queue
  // holds fewer
  a_head0_valid :
  assert property (head0_valid |-> visible >= 12'd1);
  a_head1_valid :
  assert property (head1_valid |-> head0_valid && visible >= 12'd2);
  a_head0_data :
  assert property (head0_valid |-> head0_data == (queue_count != '0 ? oldest0 : push_data));
  a_head1_data :
  assert property (head1_valid |-> head1_data == (queue_count > 12'd1 ? oldest1 : push_data));

  // Takes stay within the valid heads, and the level counts every entry
  a_take_range :
  assert property (take <= 2'(head0_valid) + 2'(head1_valid));
  a_level :
  assert property (12'(level) == queue_count);
  a_level_bound :
  assert property (int'(level) <= SPACE);

  // Banks hold at most their entries, and a slot is read only after its
  // write and written only once read. A read and a write of one slot in the
  // same cycle return the old entry, so that case counts as a read first.
  a_bank_count :
  assert property (int'(bank_count) <= 2 * BANK_DEPTH);
  a_bank_split :
  assert property (int'($countones(even_full)) + int'($countones(odd_full)) == int'(bank_count));
  a_read_even_written :
  assert property (read_even |-> even_full[even_rd_addr]);
  a_read_odd_written :
  assert property (read_odd |-> odd_full[odd_rd_addr]);
  a_write_even_free :
  assert property (write_even |-> !even_full[write_addr] || (read_even && even_rd_addr == write_addr));
  a_write_odd_free :
  assert property (write_odd |-> !odd_full[write_addr] || (read_odd && odd_rd_addr == write_addr));

  c_through_bank :
  cover property (banked_taken);
  c_level_high :
  cover property (int'(level) > BANK_DEPTH);
  c_level_limit :
  cover property (int'(level) >= ISSUE_LIMIT);
  c_push_taken :
  cover property (push_taken);
  c_take_two :
  cover property (take == 2'd2);

endmodule

bind tv_wdec_steps tv_wdec_steps_sva u_tv_wdec_steps_sva (.*);
