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
    input logic [  2:0] dma_rd_rvalid,
    input logic [  1:0] reg_load_slot,
    input logic [ 31:0] reg_load_src,
    input logic [ 15:0] reg_load_bytes,
    input logic [ 63:0] rdata,
    input logic [  1:0] rresp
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

  // Expected outcome of each load, with a serial CRC-32 of every beat but
  // the trailer
  logic [ 1:0] load_slot;
  logic [31:0] load_src;
  logic [12:0] load_beats;
  logic [12:0] beats_issued;
  logic [12:0] beats_seen;
  logic        all_okay;
  logic        trailer_ok;
  logic [31:0] crc;

  function automatic logic [31:0] crc_beat(input logic [31:0] state, input logic [63:0] data);
    crc_beat = state;
    for (int i = 0; i < 64; i++) begin
      crc_beat = (crc_beat >> 1) ^ ((crc_beat[0] ^ data[i]) ? 32'hEDB8_8320 : 32'd0);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_slot <= 2'd0;
      load_src <= 32'd0;
      load_beats <= 13'd0;
      beats_issued <= 13'd0;
      beats_seen <= 13'd0;
      all_okay <= 1'b1;
      trailer_ok <= 1'b0;
      crc <= 32'hFFFF_FFFF;
    end else if (reg_load_valid && !loading) begin
      load_slot <= reg_load_slot;
      load_src <= reg_load_src;
      load_beats <= reg_load_bytes[15:3];
      beats_issued <= 13'd0;
      beats_seen <= 13'd0;
      all_okay <= 1'b1;
      trailer_ok <= 1'b0;
      crc <= 32'hFFFF_FFFF;
    end else begin
      if (arvalid && arready) beats_issued <= beats_issued + 13'(arlen) + 13'd1;
      if (rvalid && rready) begin
        beats_seen <= beats_seen + 13'd1;
        if (rresp[1]) all_okay <= 1'b0;
        if (beats_seen == load_beats - 13'd1) trailer_ok <= (rdata[31:0] == ~crc);
        else crc <= crc_beat(crc, rdata);
      end
    end
  end

  wire load_good = all_okay && trailer_ok && (beats_seen == load_beats);

  a_addr_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> araddr == load_src + {16'd0, beats_issued, 3'b000});
  a_addr_in_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> beats_issued + 13'(arlen) + 13'd1 <= load_beats);
  a_valid_clean_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_load_done |-> dma_slot_valid[load_slot] == load_good &&
      (dma_load_status == 4'd0) == load_good);
  a_invalid_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !dma_load_done |-> !dma_slot_valid[load_slot]);
  a_other_slots_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && $past(loading) |-> ((dma_slot_valid ^ $past(dma_slot_valid)) &
                                      ~(3'd1 << load_slot)) == 3'd0);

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
