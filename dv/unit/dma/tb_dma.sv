// tv_dma unit testbench with its own AXI memory model and CRC
`timescale 1ns / 1ps

module tb_dma;

  import "DPI-C" function void tb_crc_reset();
  import "DPI-C" function void tb_crc_byte(input int value);
  import "DPI-C" function int unsigned tb_crc_value();

  localparam int MemBytes = 1 << 18;
  localparam int Timeout = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // DUT ports
  logic         arvalid;
  logic         arready;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic [  3:0] rid;
  logic [ 63:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         reg_load_valid;
  logic [  1:0] reg_load_slot;
  logic [ 31:0] reg_load_src;
  logic [ 15:0] reg_load_bytes;
  logic         dma_load_done;
  logic [  3:0] dma_load_status;
  logic [  2:0] dma_slot_valid;
  logic [  1:0] sched_slot_sel;
  logic [  2:0] rd_req;
  logic [ 29:0] rd_addr;
  logic [  2:0] dma_rd_gnt;
  logic [  2:0] dma_rd_rvalid;
  logic [255:0] dma_rd_rdata;

  tv_dma dut (.*);

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Memory model state
  byte unsigned mem[MemBytes];
  int ar_ready_pct = 100;
  int r_valid_pct = 100;
  int error_beat = -1;
  logic [1:0] error_resp = 2'b10;
  int load_beats;
  int max_in_flight = 0;
  longint error_cycle = -1;
  logic [31:0] expect_addr;
  int beats_requested;

  typedef struct {
    logic [31:0] addr;
    int len;
  } burst_t;
  burst_t bursts[$];
  int beat_in_burst = 0;
  logic arvalid_prev = 1'b0;
  logic arready_prev = 1'b0;
  logic [31:0] araddr_prev;
  logic [7:0] arlen_prev;

  // AXI subordinate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts.delete();
      beat_in_burst = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= 2'b00;
      rdata <= 64'd0;
      rid <= 4'd0;
      arvalid_prev <= 1'b0;
      arready_prev <= 1'b0;
    end else begin
      // Address channel rules
      if (arvalid_prev && !arready_prev) begin
        if (!arvalid || araddr != araddr_prev || arlen != arlen_prev)
          fail("AR changed before it was accepted");
      end
      if (arvalid && (!arvalid_prev || arready_prev) && error_cycle >= 0)
        fail("new AR presented after an error beat");
      arvalid_prev <= arvalid;
      arready_prev <= arready;
      araddr_prev <= araddr;
      arlen_prev <= arlen;

      if (arvalid && arready) begin
        if (arlen > 8'd15) fail($sformatf("ARLEN %0d", arlen));
        if (arsize != 3'd3 || arburst != 2'b01 || arid != 4'd0 || arlock != 1'b0)
          fail("fixed AR fields wrong");
        if (arcache != 4'b0011 || arprot != 3'b000) fail("ARCACHE or ARPROT wrong");
        if ((araddr & 32'hFFF) + (arlen + 1) * 8 > 4096)
          fail($sformatf("burst at %h len %0d crosses 4 KB", araddr, arlen + 1));
        if (araddr != expect_addr) fail($sformatf("AR %h, expected %h", araddr, expect_addr));
        expect_addr = araddr + (arlen + 1) * 8;
        beats_requested += arlen + 1;
        bursts.push_back('{addr: araddr, len: arlen});
        if (bursts.size() > 4) fail("more than four bursts in flight");
        if (bursts.size() > max_in_flight) max_in_flight = bursts.size();
      end
      arready <= ($urandom_range(99) < ar_ready_pct);

      // Read data
      if (rvalid && rready) begin
        if (rresp != 2'b00) error_cycle = cycle;
        load_beats++;
        if (beat_in_burst == bursts[0].len) begin
          void'(bursts.pop_front());
          beat_in_burst = 0;
        end else begin
          beat_in_burst++;
        end
      end
      if (!rvalid || rready) begin
        if (bursts.size() > 0 && $urandom_range(99) < r_valid_pct) begin
          logic [31:0] a;
          logic [63:0] d;
          a = bursts[0].addr + 8 * beat_in_burst;
          for (int b = 0; b < 8; b++) d[8*b+:8] = mem[(a+b)%MemBytes];
          rvalid <= 1'b1;
          rdata  <= d;
          rlast  <= (beat_in_burst == bursts[0].len);
          rresp  <= (load_beats == error_beat) ? error_resp : 2'b00;
        end else begin
          rvalid <= 1'b0;
          rdata  <= {2{$urandom()}};
          rlast  <= $urandom_range(1);
          rresp  <= 2'($urandom_range(3));
        end
      end
    end
  end

  // RREADY and reset checks
  logic rst_prev = 1'b0;
  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (cycle < 2) begin
    end else if (!rst_n) begin
      if (rready || arvalid || dma_load_done || dma_slot_valid != 3'd0)
        fail("outputs not quiet in reset");
    end else if (rst_prev && !rready) begin
      fail("RREADY low out of reset");
    end
  end

  // Expected slot contents
  byte unsigned slot_image[3][32768];
  int slot_bytes[3];
  bit slot_known[3];
  int loading_slot = -1;

  function automatic logic [255:0] expected_word(int slot, int word);
    logic [255:0] w;
    for (int b = 0; b < 32; b++) begin
      int i = 32 * word + b;
      w[8*b+:8] = (i < slot_bytes[slot]) ? slot_image[slot][i] : 8'd0;
    end
    return w;
  endfunction

  // Slot readers
  bit readers_on = 1'b0;
  int read_checks = 0;
  int blocked_cycles = 0;

  typedef struct {
    logic [2:0] gnt;
    bit check;
    logic [255:0] data;
  } read_t;
  read_t pipe1 = '{gnt: 3'd0, check: 1'b0, data: '0};
  read_t pipe2 = '{gnt: 3'd0, check: 1'b0, data: '0};

  always @(posedge clk) begin
    logic [2:0] req;
    logic [29:0] addr;
    req = readers_on ? 3'($urandom_range(7)) : 3'd0;
    for (int r = 0; r < 3; r++) begin
      automatic int sel = sched_slot_sel;
      automatic int limit = (sel < 3 && slot_known[sel]) ? (slot_bytes[sel] + 31) / 32 : 1024;
      addr[10*r+:10] = 10'($urandom_range(limit - 1));
    end
    rd_req  <= req;
    rd_addr <= addr;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      logic [2:0] want;
      logic blocked;
      read_t now;
      int sel;
      sel = sched_slot_sel;
      blocked = dut.u_slots.wr_en && (dut.u_slots.wr_slot == sched_slot_sel);
      if (rd_req[1]) want = 3'b010;
      else if (rd_req[2]) want = 3'b100;
      else if (rd_req[0]) want = 3'b001;
      else want = 3'b000;
      if (blocked) begin
        if (want != 0) blocked_cycles++;
        want = 3'b000;
      end
      if (dma_rd_gnt != want) fail($sformatf("grant %b for requests %b", dma_rd_gnt, rd_req));
      if (dma_rd_rvalid != pipe2.gnt)
        fail($sformatf("rvalid %b, expected %b", dma_rd_rvalid, pipe2.gnt));
      if (pipe2.check && dma_rd_rdata != pipe2.data) fail("slot read data mismatch");
      if (pipe2.check) read_checks++;
      now.gnt = dma_rd_gnt;
      now.check = 1'b0;
      now.data = '0;
      if (dma_rd_gnt != 0 && sel < 3 && slot_known[sel] && sel != loading_slot) begin
        automatic int r = dma_rd_gnt[1] ? 1 : dma_rd_gnt[2] ? 2 : 0;
        automatic int word = int'(rd_addr[10*r+:10]);
        now.check = (32 * word < slot_bytes[sel]);
        now.data  = expected_word(sel, word);
      end
      pipe2 = pipe1;
      pipe1 = now;
    end else begin
      pipe1 = '{gnt: 3'd0, check: 1'b0, data: '0};
      pipe2 = '{gnt: 3'd0, check: 1'b0, data: '0};
    end
  end

  // Image builder
  task automatic build_image(int src, int bytes, int corrupt, bit junk_high);
    tb_crc_reset();
    for (int i = 0; i < bytes - 8; i++) begin
      mem[src+i] = 8'($urandom());
      tb_crc_byte(int'(mem[src+i]));
    end
    begin
      automatic int unsigned c = tb_crc_value();
      for (int b = 0; b < 4; b++) mem[src+bytes-8+b] = 8'(c >> (8 * b));
      for (int b = 4; b < 8; b++) mem[src+bytes-8+b] = junk_high ? 8'($urandom()) : 8'd0;
    end
    if (corrupt >= 0) mem[src+corrupt] = mem[src+corrupt] ^ 8'(1 << $urandom_range(7));
  endtask

  // One load, checked against the model
  task automatic run_load(int slot, int src, int bytes, int expect_status, int corrupt = -1,
                          int err_at = -1, logic [1:0] resp = 2'b10, bit junk_high = 0);
    int n;
    build_image(src, bytes, corrupt, junk_high);
    error_beat = err_at;
    error_resp = resp;
    error_cycle = -1;
    load_beats = 0;
    beats_requested = 0;
    expect_addr = src;
    slot_known[slot] = 1'b0;
    loading_slot = slot;

    reg_load_valid <= 1'b1;
    reg_load_slot <= 2'(slot);
    reg_load_src <= src;
    reg_load_bytes <= 16'(bytes);
    @(posedge clk);
    reg_load_valid <= 1'b0;
    @(negedge clk);
    if (dma_slot_valid[slot]) fail("slot still valid after the load started");

    n = 0;
    while (!dma_load_done && n < Timeout) begin
      @(negedge clk);
      n++;
    end
    if (n >= Timeout) begin
      fail("load timed out");
      return;
    end
    if (dma_load_status != 4'(expect_status))
      fail($sformatf("load status %0d, expected %0d", dma_load_status, expect_status));
    if (dma_slot_valid[slot] != (expect_status == 0))
      fail($sformatf("slot %0d valid %b after status %0d", slot, dma_slot_valid[slot],
                     expect_status));
    if (bursts.size() != 0) fail("load finished with bursts still in flight");
    if (beats_requested != load_beats) fail("beats requested and delivered differ");
    if (expect_status == 0 && load_beats != bytes / 8) fail("wrong number of beats");
    if (expect_status == 3 && error_cycle < 0) fail("error expected but no error beat sent");

    loading_slot = -1;
    if (expect_status == 0) begin
      for (int i = 0; i < bytes; i++) slot_image[slot][i] = mem[src+i];
      slot_bytes[slot] = bytes;
      slot_known[slot] = 1'b1;
    end
    @(posedge clk);
  endtask

  function automatic int random_src(int bytes);
    return 8 * $urandom_range((MemBytes - bytes) / 8 - 1);
  endfunction

  function automatic int random_bytes();
    int pick = $urandom_range(9);
    if (pick == 0) return 32768;
    if (pick == 1) return 72;
    return 8 * $urandom_range(4096, 9);
  endfunction

  // Drain every readable word of a slot through the arbiter
  task automatic sweep_slot(int slot);
    sched_slot_sel <= 2'(slot);
    readers_on <= 1'b1;
    repeat (400) @(posedge clk);
    readers_on <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    int checks_before;
    void'($urandom(20261220));
    #0.1 rst_n = 1'b0;
    reg_load_valid = 1'b0;
    reg_load_slot = 2'd0;
    reg_load_src = 32'd0;
    reg_load_bytes = 16'd0;
    sched_slot_sel = 2'd3;
    rd_req = 3'd0;
    rd_addr = 30'd0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Smallest image, full speed
    run_load(0, 32'h100, 72, 0);

    // Largest image, unaligned across 4 KB pages
    ar_ready_pct = 70;
    r_valid_pct  = 80;
    run_load(1, 32'h1FF8 - 8 * 5, 32768, 0);
    sweep_slot(1);

    // Random loads with engine reads from another slot
    for (int k = 0; k < 14; k++) begin
      automatic int slot = $urandom_range(2);
      automatic int bytes = random_bytes();
      automatic int src = (k % 3 == 0) ? (4096 * $urandom_range(60, 1) - 8 * $urandom_range(20, 1)) :
          random_src(bytes);
      if (src + bytes > MemBytes) src = random_src(bytes);
      ar_ready_pct = $urandom_range(100, 20);
      r_valid_pct = $urandom_range(100, 20);
      sched_slot_sel <= 2'((slot + 1 + $urandom_range(1)) % 3);
      if (k % 5 == 4) sched_slot_sel <= 2'(slot);
      readers_on <= 1'b1;
      run_load(slot, src, bytes, 0);
    end
    readers_on <= 1'b0;
    for (int s = 0; s < 3; s++) sweep_slot(s);
    if (max_in_flight != 4) fail($sformatf("never reached four bursts in flight (%0d)", max_in_flight));
    if (read_checks < 1000) fail($sformatf("too few slot reads checked (%0d)", read_checks));
    if (blocked_cycles == 0) fail("no read was ever held off by a load write");

    // CRC mismatch in the payload and in the trailer
    ar_ready_pct = 100;
    r_valid_pct  = 100;
    run_load(2, 32'h4000, 1024, 4, 500);
    run_load(2, 32'h4000, 1024, 4, 1024 - 8);
    run_load(2, 32'h4000, 1024, 4, 0);

    // Only the low trailer word is compared
    run_load(2, 32'h4000, 1024, 0, -1, -1, 2'b10, 1);

    // Bus errors with bursts outstanding
    r_valid_pct = 50;
    run_load(0, 32'h8000, 32768, 3, -1, 37, 2'b10);
    run_load(0, 32'h8000, 4096, 3, -1, 0, 2'b11);
    run_load(0, 32'h8000, 4096, 3, -1, 511, 2'b10);
    run_load(0, 32'h9008, 4096, 0);
    run_load(0, 32'h9008, 4096, 3, -1, 200, 2'b11);
    if (dma_slot_valid[0]) fail("slot 0 valid after a failed reload");

    // Reset with four bursts in flight, then a load in the first cycle out of reset
    ar_ready_pct = 100;
    r_valid_pct = 3;
    build_image(32'h20000, 32768, -1, 0);
    error_beat = -1;
    error_cycle = -1;
    expect_addr = 32'h20000;
    loading_slot = 1;
    slot_known[1] = 1'b0;
    reg_load_valid <= 1'b1;
    reg_load_slot <= 2'd1;
    reg_load_src <= 32'h20000;
    reg_load_bytes <= 16'h8000;
    @(posedge clk);
    reg_load_valid <= 1'b0;
    begin
      automatic int n = 0;
      while (bursts.size() < 4 && n < 1000) begin
        @(posedge clk);
        n++;
      end
      if (bursts.size() < 4) fail("could not get four bursts in flight before reset");
    end
    repeat (3) @(posedge clk);
    if (dma_slot_valid != 3'b100) fail("slot 2 should be the valid slot going into reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int s = 0; s < 3; s++) slot_known[s] = 1'b0;
    loading_slot = -1;
    rst_n <= 1'b1;
    r_valid_pct = 60;
    run_load(2, 32'h30000, 2048, 0);
    if (dma_slot_valid != 3'b100) fail($sformatf("slot valid %b after reset and one load", dma_slot_valid));
    checks_before = read_checks;
    sweep_slot(2);
    if (read_checks == checks_before) fail("no read checked after reset");

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED (%0d slot reads checked)", read_checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
