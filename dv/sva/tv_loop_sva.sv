// Protocol checks for tv_loop, bound to every instance
module tv_loop_sva (
    input logic clk,
    input logic rst_n,
    input logic sched_lcfg_valid,
    input logic loop_lcfg_ready,
    input logic loop_layer_next,
    input logic loop_pass_valid,
    input logic wdec_pass_ready,
    input logic [3:0] loop_pass_kind,
    input logic [15:0] loop_pass_w_offset,
    input logic [4:0] loop_pass_taps,
    input logic [8:0] loop_pass_in_ch,
    input logic [8:0] loop_pass_out_ch,
    input logic wdec_term_valid,
    input logic loop_term_ready,
    input logic col_stall,
    input logic loop_rd_valid,
    input logic act_rd_ready,
    input logic loop_rd_buf,
    input logic [9:0] loop_rd_word,
    input logic [5:0] loop_rd_offset,
    input logic [63:0] loop_rd_mask,
    input logic loop_rd_bcast,
    input logic [289:0] loop_rd_tag
);

  default clocking cb @(posedge clk);
  endclocking

  // The engine clock stops while rst_n is low, and a disable iff is only
  // evaluated at clock edges. We hold the checks off for a few edges after
  // any reset to drop attempts that started before it.
  logic [2:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 3'd0;
    else if (settle != 3'd7) settle <= settle + 3'd1;
  end
  default disable iff (!rst_n || settle != 3'd7);

  // Read port holds until taken
  property p_read_hold;
    loop_rd_valid && !act_rd_ready |=> loop_rd_valid && $stable(
        {loop_rd_buf, loop_rd_word, loop_rd_offset, loop_rd_mask, loop_rd_bcast, loop_rd_tag}
    );
  endproperty
  a_read_hold :
  assert property (p_read_hold);

  // Frozen while the column stalls
  a_stall_no_term :
  assert property (col_stall |-> !loop_term_ready);
  a_stall_no_read :
  assert property (col_stall |-> !act_rd_ready);
  a_stall_freeze :
  assert property (col_stall && loop_rd_valid |=> loop_rd_valid);

  // Pass request holds until taken
  a_pass_hold :
  assert property (loop_pass_valid && !wdec_pass_ready |=> loop_pass_valid && $stable(
      {loop_pass_kind, loop_pass_w_offset, loop_pass_taps, loop_pass_in_ch, loop_pass_out_ch}
  ));

  // Tokens read nothing
  a_eop_masked :
  assert property (loop_rd_valid && loop_rd_tag[0] |-> &loop_rd_mask);

  // One config per valid assertion
  a_config_once :
  assert property (sched_lcfg_valid && loop_lcfg_ready |=> !loop_lcfg_ready);

  // A new layer reaches the port only after the old one has left it
  a_layer_next_moves :
  assert property (loop_layer_next |-> !col_stall && (!loop_rd_valid || act_rd_ready));

endmodule

bind tv_loop tv_loop_sva u_tv_loop_sva (.*);
