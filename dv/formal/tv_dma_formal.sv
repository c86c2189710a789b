// Formal harness for tv_dma loads, with an AXI subordinate model
module tv_dma_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        arready,
    input logic        rvalid,
    input logic [ 3:0] rid,
    input logic [63:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        reg_load_valid,
    input logic [ 1:0] reg_load_slot,
    input logic [31:0] reg_load_src,
    input logic [15:0] reg_load_bytes,
    input logic [ 1:0] sched_slot_sel,
    input logic [ 2:0] rd_req,
    input logic [29:0] rd_addr
);

  `include "tv_defs.vh"
  `include "tv_dma_defs.vh"

  logic arvalid;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rready;
  logic dma_load_done;
  logic [TV_ERR_W-1:0] dma_load_status;
  logic [TV_SLOTS-1:0] dma_slot_valid;
  logic [2:0] dma_rd_gnt;
  logic [2:0] dma_rd_rvalid;
  logic [255:0] dma_rd_rdata;

  tv_dma dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .arvalid        (arvalid),
      .arready        (arready),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .arsize         (arsize),
      .arburst        (arburst),
      .arlock         (arlock),
      .arcache        (arcache),
      .arprot         (arprot),
      .rvalid         (rvalid),
      .rready         (rready),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .reg_load_valid (reg_load_valid),
      .reg_load_slot  (reg_load_slot),
      .reg_load_src   (reg_load_src),
      .reg_load_bytes (reg_load_bytes),
      .dma_load_done  (dma_load_done),
      .dma_load_status(dma_load_status),
      .dma_slot_valid (dma_slot_valid),
      .sched_slot_sel (sched_slot_sel),
      .rd_req         (rd_req),
      .rd_addr        (rd_addr),
      .dma_rd_gnt     (dma_rd_gnt),
      .dma_rd_rvalid  (dma_rd_rvalid),
      .dma_rd_rdata   (dma_rd_rdata)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  wire ar_fire = arvalid && arready;
  wire beat = rvalid && rready;

  // AXI subordinate: bursts return in order, rlast on the last beat, and
  // the interconnect is reset with the block
  logic [7:0] burst_len[0:3];
  logic [2:0] accepted;
  logic [7:0] beat_in_burst;
  wire [2:0] ar_slot = accepted - (beat && rlast);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 3'd0;
      beat_in_burst <= 8'd0;
      for (int i = 0; i < 4; i++) burst_len[i] <= 8'd0;
    end else begin
      if (beat && rlast) begin
        for (int i = 0; i < 3; i++) burst_len[i] <= burst_len[i+1];
      end
      if (ar_fire && ar_slot < 3'd4) burst_len[ar_slot[1:0]] <= arlen;
      accepted <= accepted + ar_fire - (beat && rlast);
      if (beat) beat_in_burst <= rlast ? 8'd0 : beat_in_burst + 8'd1;
    end
  end

  always @(*) begin
    if (accepted == 3'd0) assume (!rvalid);
    if (rvalid) assume (rlast == (beat_in_burst == burst_len[0]));
    // arlock is 0, so EXOKAY never comes back
    if (rvalid) assume (rresp != 2'b01);
  end

  // tv_reg sends one legal load at a time and waits for its completion
  logic load_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_open <= 1'b0;
    else if (reg_load_valid) load_open <= 1'b1;
    else if (dma_load_done) load_open <= 1'b0;
  end

  always @(*) begin
    if (load_open) assume (!reg_load_valid);
    if (reg_load_valid) begin
      assume (reg_load_slot != TV_SLOT_NONE);
      assume (reg_load_src[2:0] == 3'd0);
      assume (reg_load_bytes[2:0] == 3'd0);
      assume (reg_load_bytes >= 16'd72 && reg_load_bytes <= 16'h8000);
    end
  end

  // Expected outcome of the running load
  logic [1:0] load_slot;
  logic [31:0] load_src;
  logic [12:0] load_beats;
  logic [12:0] beats_issued;
  logic [12:0] beats_seen;
  logic all_okay;
  logic trailer_ok;
  logic [2:0] valid_past;
  logic reset_past;

  wire is_trailer = (beats_seen == load_beats - 13'd1);

  // The RTL registers each beat before it folds it into the CRC
  logic last_error;
  logic [63:0] last_data;
  logic beat_past;
  logic start_past;
  logic [31:0] crc_past;
  logic [31:0] crc_next_past;
  logic fold_past;

  wire fold = dut.beat_s1 && !dut.last_s1;

  always @(posedge clk) begin
    if (beat) begin
      last_error <= rresp[1];
      last_data  <= rdata;
    end
    beat_past <= beat && rst_n;
    start_past <= reg_load_valid && rst_n;
    crc_past <= dut.crc;
    crc_next_past <= dut.crc_next;
    fold_past <= fold && rst_n;
  end

  wire staged = dut.beat_s1;
  wire [31:0] crc_staged = (staged && !dut.last_s1) ? dut.crc_next : dut.crc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_slot <= 2'd0;
      load_src <= 32'd0;
      load_beats <= 13'd0;
      beats_issued <= 13'd0;
      beats_seen <= 13'd0;
      all_okay <= 1'b1;
      trailer_ok <= 1'b0;
      valid_past <= 3'd0;
      reset_past <= 1'b1;
    end else begin
      valid_past <= dma_slot_valid;
      reset_past <= 1'b0;
      if (reg_load_valid) begin
        load_slot <= reg_load_slot;
        load_src <= reg_load_src;
        load_beats <= reg_load_bytes[15:3];
        beats_issued <= 13'd0;
        beats_seen <= 13'd0;
        all_okay <= 1'b1;
        trailer_ok <= 1'b0;
      end else begin
        if (ar_fire) beats_issued <= beats_issued + {5'd0, arlen} + 13'd1;
        if (beat) begin
          beats_seen <= beats_seen + 13'd1;
          if (rresp[1]) all_okay <= 1'b0;
          if (is_trailer) trailer_ok <= (rdata[31:0] == ~crc_staged);
        end
      end
    end
  end

  wire [12:0] presented = beats_issued + (arvalid ? {5'd0, arlen} + 13'd1 : 13'd0);
  wire load_good = all_okay && trailer_ok && (beats_seen == load_beats);
  wire [12:0] burst_beats = {5'd0, arlen} + 13'd1;

  always @(posedge clk) begin
    if (started && rst_n) begin
      // No burst crosses 4 KB
      assert (!arvalid || ({20'd0, araddr[11:0]} + {burst_beats, 3'b000}) <= 32'd4096);

      // Addresses run from the source upwards and stay inside the image
      assert (!arvalid || araddr == load_src + {16'd0, beats_issued, 3'b000});
      assert (!arvalid || beats_issued + burst_beats <= load_beats);

      // A slot turns valid only at the end of a clean load with a matching
      // trailer, and a load touches no other slot
      for (int s = 0; s < 3; s++) begin
        assert (!(dma_slot_valid[s] && !valid_past[s]) ||
            (dma_load_done && load_slot == s && load_good));
        assert (!(load_open && load_slot == s && !dma_load_done) || !dma_slot_valid[s]);
        assert (!(load_open && load_slot != s) || dma_slot_valid[s] == valid_past[s]);
      end
      assert (!dma_load_done || load_open);
      assert (!dma_load_done || (dma_slot_valid[load_slot] == load_good));
      assert (!dma_load_done || ((dma_load_status == TV_ERR_NONE) == load_good));

      // The CRC starts from its initial value at every load and changes
      // only by folding the staged beat, so it covers every beat but the
      // trailer, in order
      assert (!start_past || dut.crc == 32'hFFFF_FFFF);
      assert (start_past || dut.crc == (fold_past ? crc_next_past : crc_past));
      assert (!dut.beat_s1 || dut.data_s1 == last_data);
      assert (!dut.beat_s1 || dut.last_s1 == (beats_seen == load_beats));

      // At most four bursts in flight
      assert (accepted + arvalid <= 3'd4);

      // Load state of the RTL, which also speeds up the solver
      assert (dut.state == (load_open && !dma_load_done));
      assert (!load_open || dut.slot == load_slot);
      assert (!load_open || dut.last_beat == load_beats - 13'd1);
      assert (load_open || !dut.beat_s1);
      assert (dut.beat_count == beats_seen);
      assert (beats_seen <= load_beats);
      assert (presented <= load_beats);
      assert (dut.beat_s1 == beat_past);
      assert (!dut.beat_s1 || dut.error_s1 == last_error);
      assert ((dut.bus_error || (dut.beat_s1 && dut.error_s1)) == !all_okay);
      assert (dut.u_issue.in_flight == accepted + arvalid);
      assert (load_open && !dma_load_done || (!arvalid && accepted == 3'd0));
      assert (dut.u_issue.next_addr == load_src + {16'd0, presented, 3'b000});
      assert (dut.u_issue.beats_left == load_beats - presented);
      assert (!arvalid || arlen <= 8'd15);

      // Reachability within the proof depth
      cover (dma_load_done && load_good);
      cover (dma_load_done && !all_okay);

      // Every flag is clear after a reset
      assert (!reset_past || dma_slot_valid == 3'd0);
    end
  end

endmodule
