// Port-level testbench of tv_top for the synthesized netlist in Icarus
`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 2604;
  localparam integer IMAGE_WORDS = 4096;
  localparam [31:0] IMAGE_BASE = 32'h0001_0000;
  localparam [31:0] IMAGE1_BASE = 32'h0002_0000;

  // Register map and codes of sw/tv_regs.h
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h004;
  localparam [11:0] REG_PREEMPH = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_IRQ_STATUS = 12'h010;
  localparam [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam [11:0] REG_ERR_STATUS = 12'h018;
  localparam [11:0] REG_ERR_FIRST = 12'h01C;
  localparam [11:0] REG_DESC0 = 12'h020;
  localparam [11:0] REG_DESC_PUSH = 12'h030;
  localparam [11:0] REG_DESC_DONE = 12'h034;
  localparam [11:0] REG_UNMAPPED = 12'h3F0;
  localparam [31:0] ID_VALUE = 32'h5456_4B31;
  localparam [31:0] STATUS_RESET = (32'd3 << 13) | (32'd3 << 15);
  localparam [31:0] STATUS_SLOT_VALID_MASK = 32'h0000_0007;
  localparam [31:0] ERR_FIRST_VALID = 32'h8000_0000;
  localparam [31:0] IRQ_ERROR_MASK = 32'h0000_0004;
  localparam [7:0] OP_LOAD = 8'd1;
  localparam integer ERR_DESC_BAD = 1;
  localparam integer ERR_LOAD_CRC = 4;

  reg         clk = 1'b0;
  reg         rst_n;
  reg  [11:0] paddr = 12'h0;
  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [31:0] pwdata = 32'h0;
  reg  [ 3:0] pstrb = 4'h0;
  reg  [ 2:0] pprot = 3'h0;
  wire        pready;
  wire [31:0] prdata;
  wire        pslverr;
  wire        arvalid;
  reg         arready = 1'b0;
  wire [ 3:0] arid;
  wire [31:0] araddr;
  wire [ 7:0] arlen;
  wire [ 2:0] arsize;
  wire [ 1:0] arburst;
  wire        arlock;
  wire [ 3:0] arcache;
  wire [ 2:0] arprot;
  reg         rvalid;
  wire        rready;
  reg  [63:0] rdata;
  reg  [ 1:0] rresp = 2'b00;
  reg         rlast;
  reg         tvalid = 1'b0;
  reg  [31:0] tdata = 32'h0;
  wire        tready;
  wire        irq;

  always #(PERIOD / 2) clk = !clk;

  tv_top u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (4'h0),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .tvalid (tvalid),
      .tready (tready),
      .tdata  (tdata),
      .irq    (irq)
  );

  integer errors = 0;
  integer cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Progress of long netlist runs
  always @(posedge clk) begin
    if (cycle % 2000 == 0 && cycle != 0) $display("cycle %0d", cycle);
  end

  task fail;
    input [8*96-1:0] what;
    begin
      $display("ERROR cycle %0d: %0s", cycle, what);
      errors = errors + 1;
    end
  endtask

  // Control outputs
  wire [54:0] control = {
    tready, arvalid, rready, pready, pslverr, irq, arid, araddr, arlen, arsize, arburst
  };
  wire [7:0] axi_attr = {arlock, arcache, arprot};

  task check_known;
    input [8*40-1:0] phase;
    begin
      if (^control === 1'bx || ^axi_attr === 1'bx) begin
        $display("ERROR cycle %0d: %0s: tready %b arvalid %b rready %b pready %b pslverr %b irq %b",
                 cycle, phase, tready, arvalid, rready, pready, pslverr, irq);
        $display("  arid %h araddr %h arlen %h arsize %h arburst %h arlock %b arcache %h arprot %h",
                 arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot);
        errors = errors + 1;
      end
    end
  endtask

  // AXI read memory
  // Bursts are served in order, at most four accepted ahead of the data.
  reg     [63:0] memory             [0:2*IMAGE_WORDS-1];
  reg     [31:0] burst_addr         [              0:3];
  reg     [ 7:0] burst_len          [              0:3];
  reg     [ 2:0] burst_count = 3'd0;
  reg     [ 1:0] burst_head = 2'd0;
  reg     [ 1:0] burst_tail = 2'd0;
  reg     [ 7:0] beat = 8'd0;
  reg            stall = 1'b0;
  integer        ar_accepted = 0;
  integer        beats_sent = 0;

  function [63:0] memory_word;
    input [31:0] addr;
    begin
      if (addr >= IMAGE_BASE && addr < IMAGE_BASE + 8 * IMAGE_WORDS)
        memory_word = memory[(addr-IMAGE_BASE)>>3];
      else if (addr >= IMAGE1_BASE && addr < IMAGE1_BASE + 8 * IMAGE_WORDS)
        memory_word = memory[IMAGE_WORDS+((addr-IMAGE1_BASE)>>3)];
      else memory_word = 64'h0;
    end
  endfunction

  // The outputs as they stand before each rising edge. The netlist's flops
  // switch in the active region of the edge, so a read at the edge would race.
  reg        arvalid_early;
  reg        rready_early;
  reg [31:0] araddr_early;
  reg [ 7:0] arlen_early;
  reg [ 2:0] arsize_early;
  reg [ 1:0] arburst_early;

  always @(negedge clk) begin
    #(PERIOD / 4);
    arvalid_early = arvalid;
    rready_early  = rready;
    araddr_early  = araddr;
    arlen_early   = arlen;
    arsize_early  = arsize;
    arburst_early = arburst;
  end

  wire address_taken = arvalid_early === 1'b1 && arready;
  wire beat_taken = rvalid && rready_early === 1'b1;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      arready <= 1'b0;
      burst_count <= 3'd0;
      burst_head <= 2'd0;
      burst_tail <= 2'd0;
      beat <= 8'd0;
      stall <= 1'b0;
    end else begin
      if (address_taken) begin
        if (arsize_early !== 3'd3 || arburst_early !== 2'b01 || araddr_early[2:0] !== 3'd0)
          fail("AXI burst is not INCR of aligned 8-byte beats");
        burst_addr[burst_tail] <= araddr_early;
        burst_len[burst_tail] <= arlen_early;
        burst_tail <= burst_tail + 2'd1;
        ar_accepted = ar_accepted + 1;
      end
      burst_count <= burst_count + (address_taken ? 3'd1 : 3'd0) - ((beat_taken && rlast) ? 3'd1 : 3'd0);
      arready <= burst_count + (address_taken ? 3'd1 : 3'd0) < 3'd4 && cycle % 3 != 0;

      if (beat_taken) begin
        beats_sent = beats_sent + 1;
        if (rlast) begin
          burst_head <= burst_head + 2'd1;
          beat <= 8'd0;
        end else begin
          beat <= beat + 8'd1;
        end
      end

      // A beat once offered stays until it is taken
      if (!(rvalid && !beat_taken)) stall <= cycle % 5 == 0;
    end
  end

  always @(*) begin
    rvalid = burst_count != 3'd0 && !stall;
    rdata  = memory_word(burst_addr[burst_head] + {beat, 3'b000});
    rlast  = beat == burst_len[burst_head];
  end

  // APB
  task apb_access;
    input write;
    input [11:0] addr;
    input [31:0] wdata;
    input [3:0] strb;
    output [31:0] rdata_out;
    output error_out;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = write ? wdata : 32'h0;
      pstrb = write ? strb : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      #(PERIOD / 4);
      while (pready !== 1'b1) begin
        if (pready !== 1'b0) fail("pready unknown in the access phase");
        @(negedge clk);
        #(PERIOD / 4);
      end
      rdata_out = prdata;
      error_out = pslverr;

      // A following access starts its setup phase at the next falling edge
      @(posedge clk);
      #(PERIOD / 4);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task apb_write;
    input [11:0] addr;
    input [31:0] data;
    reg [31:0] unused;
    reg error_flag;
    begin
      apb_access(1'b1, addr, data, 4'hF, unused, error_flag);
      if (error_flag !== 1'b0) fail("write returned PSLVERR");
    end
  endtask

  task expect_reg;
    input [11:0] addr;
    input [31:0] mask;
    input [31:0] want;
    input [8*40-1:0] what;
    reg [31:0] data;
    reg error_flag;
    begin
      apb_access(1'b0, addr, 32'h0, 4'h0, data, error_flag);
      if (error_flag !== 1'b0 || (data & mask) !== (want & mask)) begin
        $display("ERROR cycle %0d: %0s: read %h (pslverr %b), want %h under mask %h", cycle, what,
                 data, error_flag, want, mask);
        errors = errors + 1;
      end
    end
  endtask

  // Descriptors
  integer done_count = 0;

  task push_desc;
    input [127:0] desc;
    begin
      apb_write(REG_DESC0, desc[31:0]);
      apb_write(REG_DESC0 + 12'h4, desc[63:32]);
      apb_write(REG_DESC0 + 12'h8, desc[95:64]);
      apb_write(REG_DESC0 + 12'hC, desc[127:96]);
      apb_write(REG_DESC_PUSH, 32'h0);
    end
  endtask

  task wait_desc;
    input integer want_status;
    input integer timeout;
    reg [31:0] data;
    reg error_flag;
    integer polls;
    begin
      done_count = done_count + 1;
      data = 32'h0;
      polls = 0;
      while (data[15:0] !== done_count[15:0] && polls < timeout) begin
        repeat (16) @(posedge clk);
        apb_access(1'b0, REG_DESC_DONE, 32'h0, 4'h0, data, error_flag);
        polls = polls + 1;
      end
      if (data[15:0] !== done_count[15:0]) fail("descriptor did not complete");
      else if (data[19:16] !== want_status[3:0]) begin
        $display("ERROR cycle %0d: descriptor %0d status %0d, want %0d", cycle, done_count,
                 data[19:16], want_status);
        errors = errors + 1;
      end
    end
  endtask

  function [127:0] load_desc;
    input [1:0] slot;
    input [31:0] source;
    input [15:0] bytes;
    begin
      load_desc = {32'h0, 16'h0, bytes, source, 16'h0, 6'h0, slot, OP_LOAD};
    end
  endfunction

  // Tests
  reg [31:0] data;
  reg error_flag;
  reg [8*16-1:0] test_name;
  reg [8*256-1:0] image_file;
  reg [8*256-1:0] image1_file;
  integer image_bytes;
  integer image1_bytes;
  integer word;

  task test_reset;
    begin
      expect_reg(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID after reset");
      expect_reg(REG_STATUS, 32'hFFFF_FFFF, STATUS_RESET, "STATUS after reset");
      repeat (100) begin
        @(negedge clk);
        check_known("idle after reset");
      end
    end
  endtask

  task test_registers;
    begin
      expect_reg(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
      expect_reg(REG_CTRL, 32'hFFFF_FFFF, 32'h4, "CTRL reset");
      expect_reg(REG_STATUS, 32'hFFFF_FFFF, STATUS_RESET, "STATUS reset");

      // byte strobes
      apb_write(REG_PREEMPH, 32'h0000_1234);
      apb_access(1'b1, REG_PREEMPH, 32'h0000_AB00, 4'b0010, data, error_flag);
      expect_reg(REG_PREEMPH, 32'h0000_FFFF, 32'h0000_AB34, "PREEMPH byte strobe");

      // read-only and unmapped
      apb_write(REG_ID, 32'h0);
      expect_reg(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID after a write");
      apb_access(1'b0, REG_UNMAPPED, 32'h0, 4'h0, data, error_flag);
      if (error_flag !== 1'b1 || data !== 32'h0) fail("unmapped read must give PSLVERR and 0");
      apb_access(1'b1, REG_UNMAPPED, 32'hFFFF_FFFF, 4'hF, data, error_flag);
      if (error_flag !== 1'b1) fail("unmapped write must give PSLVERR");

      // bad opcode, error status and interrupt
      apb_write(REG_IRQ_ENABLE, IRQ_ERROR_MASK);
      push_desc(128'h7);
      wait_desc(ERR_DESC_BAD, 100);
      expect_reg(REG_ERR_STATUS, 32'h1 << ERR_DESC_BAD, 32'h1 << ERR_DESC_BAD, "DESC_BAD sticky");
      expect_reg(REG_ERR_FIRST, 32'hFFFF_FFFF, ERR_FIRST_VALID | ERR_DESC_BAD, "ERR_FIRST");
      if (irq !== 1'b1) fail("irq must be high with an enabled error");
      apb_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
      apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
      expect_reg(REG_ERR_FIRST, 32'hFFFF_FFFF, 32'h0, "ERR_FIRST cleared");
      @(negedge clk);
      if (irq !== 1'b0) fail("irq must fall once the error is cleared");

      // a good load and one with a flipped byte
      push_desc(load_desc(2'd0, IMAGE_BASE, image_bytes[15:0]));
      wait_desc(0, 2000);
      expect_reg(REG_STATUS, STATUS_SLOT_VALID_MASK, 32'h1, "slot 0 valid after a load");
      push_desc(load_desc(2'd1, IMAGE1_BASE, image_bytes[15:0]));
      wait_desc(ERR_LOAD_CRC, 2000);
      expect_reg(REG_STATUS, STATUS_SLOT_VALID_MASK, 32'h1, "slot 1 invalid after a CRC error");
      expect_reg(REG_ERR_STATUS, 32'h1 << ERR_LOAD_CRC, 32'h1 << ERR_LOAD_CRC, "LOAD_CRC sticky");
      if (ar_accepted == 0 || beats_sent < 2 * image_bytes / 8)
        fail("loads did not read the whole image twice");
      check_known("end of test");
    end
  endtask

  // Hop test
  // The script and the PCM beats come from the C models (hop_script.c).
  localparam integer SCRIPT_DEPTH = 1024;
  localparam integer PCM_DEPTH = 65536;
  localparam [3:0] OP_WRITE = 4'd0;
  localparam [3:0] OP_DESC = 4'd1;
  localparam [3:0] OP_READ = 4'd2;
  localparam [3:0] OP_POLL = 4'd3;
  localparam [3:0] OP_STREAM = 4'd4;
  localparam [3:0] OP_IRQ = 4'd5;
  localparam [3:0] OP_WINDOW = 4'd6;
  localparam [3:0] OP_END = 4'd15;
  localparam integer POLL_GAP = 32;

  reg     [     79:0] script               [0:SCRIPT_DEPTH-1];
  reg     [     31:0] pcm                  [   0:PCM_DEPTH-1];
  reg     [8*256-1:0] script_file;
  reg     [8*256-1:0] pcm_file;
  reg                 watch_outputs = 1'b0;
  integer             output_errors = 0;
  integer             step = 0;
  integer             beats = 0;
  integer             last_beat_cycle = 0;
  integer             script_lines;
  integer             pcm_lines;

  // Every control output stays known from reset on
  always @(negedge clk) begin
    if (watch_outputs && (^control === 1'bx || ^axi_attr === 1'bx)) begin
      if (output_errors < 10) check_known("hop");
      else errors = errors + 1;
      output_errors = output_errors + 1;
    end
  end

  task send_beats;
    input integer count;
    input integer gap;
    integer sent;
    begin
      for (sent = 0; sent < count; sent = sent + 1) begin
        @(negedge clk);
        repeat (gap) @(negedge clk);
        tvalid = 1'b1;
        tdata  = pcm[beats];
        #(PERIOD / 4);
        while (tready !== 1'b1) begin
          if (tready !== 1'b0) fail("tready unknown");
          @(negedge clk);
          #(PERIOD / 4);
        end
        @(posedge clk);
        last_beat_cycle = cycle;
        beats = beats + 1;
        #(PERIOD / 4);
        tvalid = 1'b0;
      end
    end
  endtask

  task run_step;
    input [79:0] entry;
    reg [3:0] op;
    reg [11:0] addr;
    reg [31:0] mask;
    reg [31:0] value;
    integer polls;
    begin
      {op, addr, mask, value} = entry;
      case (op)
        OP_WRITE:  apb_write(addr, value);
        OP_DESC: begin
          apb_write(addr, 32'h0);
          wait_desc(value, 2000);
        end
        OP_READ: begin
          apb_access(1'b0, addr, 32'h0, 4'h0, data, error_flag);
          if (error_flag !== 1'b0 || (data & mask) !== (value & mask)) begin
            $display(
                "ERROR cycle %0d: step %0d: register %h reads %h (pslverr %b), want %h under mask %h",
                cycle, step, addr, data, error_flag, value, mask);
            errors = errors + 1;
          end
        end
        OP_POLL: begin
          data  = ~value;
          polls = 0;
          while ((data & mask) !== (value & mask) && polls < 100000 / POLL_GAP) begin
            repeat (POLL_GAP) @(posedge clk);
            apb_access(1'b0, addr, 32'h0, 4'h0, data, error_flag);
            polls = polls + 1;
          end
          if ((data & mask) !== (value & mask)) begin
            $display("ERROR cycle %0d: step %0d: register %h still reads %h, want %h under mask %h",
                     cycle, step, addr, data, value, mask);
            errors = errors + 1;
          end
        end
        OP_STREAM: send_beats(value, mask);
        OP_IRQ: begin
          @(negedge clk);
          if (irq !== value[0]) begin
            $display("ERROR cycle %0d: step %0d: irq %b, want %b", cycle, step, irq, value[0]);
            errors = errors + 1;
          end
        end
        OP_WINDOW: begin
          apb_access(1'b0, addr, 32'h0, 4'h0, data, error_flag);
          if (error_flag !== 1'b0 || data < mask || data > cycle - last_beat_cycle) begin
            $display("ERROR cycle %0d: step %0d: register %h reads %0d, want %0d to %0d", cycle,
                     step, addr, data, mask, cycle - last_beat_cycle);
            errors = errors + 1;
          end
        end
        default:   fail("unknown script operation");
      endcase
    end
  endtask

  task test_hop;
    begin
      for (word = 0; word < SCRIPT_DEPTH; word = word + 1) script[word] = {OP_END, 76'h0};
      $readmemh(script_file, script, 0, script_lines - 1);
      $readmemh(pcm_file, pcm, 0, pcm_lines - 1);
      watch_outputs = 1'b1;
      step = 0;
      while (script[step][79:76] !== OP_END && step < SCRIPT_DEPTH) begin
        run_step(script[step]);
        step = step + 1;
      end
      if (step == 0) fail("empty script");
      if (ar_accepted == 0 || beats == 0) fail("no load or no PCM");
      $display("%0d script steps, %0d PCM beats, hop window from the last beat %0d cycles", step,
               beats, cycle - last_beat_cycle);
    end
  endtask

  // Seeded random start
  // With +seed=N every flop without reset and every macro starts at a random
  // value drawn from this sequence, and rst_n is low from time zero. Without
  // it they start at X and rst_n is unknown for the first edges.
  integer init_seed;
  reg init_random;
  reg init_ready;

  function [31:0] random_word;
    input unused;
    begin
      random_word = $random(init_seed);
    end
  endfunction

  initial begin
    init_random = $value$plusargs("seed=%d", init_seed);
    if (init_random) rst_n = 1'b0;
    init_ready = 1'b1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    if (!$value$plusargs("image=%s", image_file)) image_file = "";
    if (!$value$plusargs("image_bytes=%d", image_bytes)) image_bytes = 0;
    if (!$value$plusargs("image1=%s", image1_file)) image1_file = "";
    if (!$value$plusargs("image1_bytes=%d", image1_bytes)) image1_bytes = 0;
    if (!$value$plusargs("script=%s", script_file)) script_file = "";
    if (!$value$plusargs("pcm=%s", pcm_file)) pcm_file = "";
    if (!$value$plusargs("script_lines=%d", script_lines)) script_lines = 1;
    if (!$value$plusargs("pcm_lines=%d", pcm_lines)) pcm_lines = 1;
    for (word = 0; word < 2 * IMAGE_WORDS; word = word + 1) memory[word] = 64'h0;
    if (image_bytes != 0) begin
      $readmemh(image_file, memory, 0, (image_bytes + 7) / 8 - 1);

      // The second region holds the other model, or a copy with a flipped byte
      if (image1_bytes != 0) begin
        $readmemh(image1_file, memory, IMAGE_WORDS, IMAGE_WORDS + (image1_bytes + 7) / 8 - 1);
      end else begin
        for (word = 0; word < IMAGE_WORDS; word = word + 1) memory[IMAGE_WORDS+word] = memory[word];
        memory[IMAGE_WORDS+image_bytes/16] = memory[IMAGE_WORDS+image_bytes/16] ^ 64'h0000_0100;
      end
    end

    // From X, rst_n stays unknown for a few edges before it is asserted, as
    // after power-up.
    if (init_random) begin
      $display("random start, seed %0d", init_seed);
      repeat (5) @(posedge clk);
    end else begin
      rst_n = 1'bx;
      repeat (3) @(posedge clk);
      #(PERIOD / 4) rst_n = 1'b0;
      repeat (2) @(posedge clk);
    end
    repeat (6) begin
      @(negedge clk);
      check_known("in reset");
      if ({tready, arvalid, rready, pready, irq} !== 5'b0)
        fail("tready, arvalid, rready, pready and irq must be low in reset");
    end
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check_known("leaving reset");
    end

    if (test_name == "reset") test_reset;
    else if (test_name == "registers") begin
      if (image_bytes == 0) fail("no model image given");
      else test_registers;
    end else if (test_name == "hop") begin
      if (image_bytes == 0 || image1_bytes == 0) fail("two model images are needed");
      else test_hop;
    end else fail("unknown test");

    $display("%0d cycles, %0d bursts, %0d beats", cycle, ar_accepted, beats_sent);
    if (errors == 0) $display("PASS tb_gate %0s", test_name);
    else $display("FAIL tb_gate %0s, %0d errors", test_name, errors);
    $finish;
  end

  // Cycle watchdog
  integer watchdog_cycles;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    wait (cycle >= watchdog_cycles);
    fail("watchdog");
    $display("FAIL tb_gate %0s, watchdog", test_name);
    $finish;
  end

endmodule
