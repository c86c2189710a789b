// Bound checker for tv_dma: AXI read rules, beat accounting, slot arbiter
module tv_dma_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         arvalid,
    input logic         arready,
    input logic [ 31:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic         rvalid,
    input logic         rready,
    input logic         rlast,
    input logic         reg_load_valid,
    input logic         dma_load_done,
    input logic [  3:0] dma_load_status,
    input logic [  2:0] dma_slot_valid,
    input logic [  1:0] sched_slot_sel,
    input logic         write_s2,
    input logic [  1:0] slot,
    input logic [  2:0] rd_req,
    input logic [  2:0] dma_rd_gnt,
    input logic [  2:0] dma_rd_rvalid
);

  // Address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen));

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen <= 8'd15 && arsize == 3'd3 && arburst == 2'b01 && araddr[2:0] == 3'd0);

  a_ar_4kb :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> ({20'd0, araddr[11:0]} + {21'd0, arlen, 3'b000} + 32'd8) <= 32'd4096);

  // Bursts and beats in flight
  int bursts;
  int beats;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts <= 0;
      beats  <= 0;
    end else begin
      bursts <= bursts + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      beats  <= beats + (arvalid && arready ? int'(arlen) + 1 : 0) - int'(rvalid && rready);
    end
  end

  a_four_bursts : assert property (@(posedge clk) disable iff (!rst_n) bursts <= 4);

  a_beats_owed : assert property (@(posedge clk) disable iff (!rst_n) beats >= 0);

  a_done_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) dma_load_done |-> bursts == 0 && beats == 0);

  // RREADY follows reset
  always @(posedge clk) begin
    if (!rst_n) a_rready_reset : assert (!rready && !arvalid);
  end

  a_rready_live : assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready);

  // Load handshake
  logic loading;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loading <= 1'b0;
    else if (reg_load_valid && !loading) loading <= 1'b1;
    else if (dma_load_done) loading <= 1'b0;
  end

  a_one_load : assert property (@(posedge clk) disable iff (!rst_n) reg_load_valid |-> !loading);

  a_valid_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_slot_valid & ~$past(dma_slot_valid)) != 3'd0 |->
      dma_load_done && dma_load_status == 4'd0);

  // Slot arbiter
  a_gnt_onehot : assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dma_rd_gnt));

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (dma_rd_gnt & ~rd_req) == 3'd0);

  a_gnt_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_s2 && slot == sched_slot_sel |-> dma_rd_gnt == 3'd0);

  a_rvalid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##2 dma_rd_rvalid == $past(dma_rd_gnt, 2));

endmodule

bind tv_dma tv_dma_sva u_tv_dma_sva (.*);
