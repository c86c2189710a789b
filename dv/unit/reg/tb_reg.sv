// tv_reg unit testbench with stand-ins for tv_mel, tv_dma, tv_sched and tv_det
`timescale 1ns / 1ps

module tb_reg;

  import "DPI-C" function void tb_desc_load(
    input int slot, input int src, input int bytes, input int irq,
    output int w0, output int w1, output int w2, output int w3);
  import "DPI-C" function void tb_desc_bind(
    input int model, input int slot, input int chan, input int replace, input int at_hop,
    input int irq, output int w0, output int w1, output int w2, output int w3);
  import "DPI-C" function void tb_desc_thresh(
    input int model, input int class_index, input int on, input int off, input int refractory,
    input int irq, output int w0, output int w1, output int w2, output int w3);

  // Register map, typed from the register table
  localparam logic [11:0] RegId = 12'h000, RegCtrl = 12'h004, RegPreemph = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C, RegIrqStatus = 12'h010, RegIrqEnable = 12'h014;
  localparam logic [11:0] RegErrStatus = 12'h018, RegErrFirst = 12'h01C, RegDesc0 = 12'h020;
  localparam logic [11:0] RegDescPush = 12'h030, RegDescDone = 12'h034;
  localparam logic [11:0] RegEventCount = 12'h040, RegEventHop = 12'h044;
  localparam logic [11:0] RegEventInfo = 12'h048, RegEventPop = 12'h04C, RegHop = 12'h050;
  localparam logic [11:0] RegPerfHop = 12'h054, RegPerfCol = 12'h058, RegPerfOver = 12'h05C;
  localparam logic [11:0] RegMelFloor = 12'h060, RegMelCtrl = 12'h064, RegMelScale = 12'h068;
  localparam logic [11:0] RegTabAddr = 12'h070, RegTabData = 12'h074, RegDetCfg = 12'h080;
  localparam logic [11:0] RegPerfDrop = 12'h084;
  localparam logic [31:0] CtrlReset = 32'h4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // APB
  logic [11:0] paddr = '0;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready, pslverr, irq;
  logic [31:0] prdata;

  // Unit outputs
  logic reg_run, reg_preemph_en, reg_mtab_wr, reg_mtab_rd, reg_load_valid, reg_bind_valid;
  logic reg_bind_model, reg_bind_chan, reg_thresh_valid, reg_thresh_model, reg_evt_pop;
  logic reg_zero_skip;
  logic [15:0] reg_preemph_coef, reg_load_bytes;
  logic [31:0] reg_mel_floor, reg_mel_ctrl, reg_mel_scale, reg_mtab_wdata, reg_det_cfg;
  logic [31:0] reg_load_src, reg_bind_at_hop;
  logic [8:0] reg_mtab_addr;
  logic [1:0] reg_load_slot, reg_bind_slot;
  logic [3:0] reg_thresh_class;
  logic [7:0] reg_thresh_on, reg_thresh_off, reg_thresh_refr;

  // Stand-in outputs
  logic [31:0] mel_mtab_rdata = '0, mel_hop = '0, sched_hop_cycles = '0, det_evt_hop;
  logic mel_mtab_rvalid = 1'b0, dma_load_done = 1'b0;
  logic [3:0] dma_load_status = '0;
  logic [2:0] dma_slot_valid = '0, sched_slot_busy;
  logic [1:0] sched_bound = '0, sched_pending;
  logic [3:0] sched_model_slot = 4'hF;
  logic sched_busy = 1'b0, sched_hop_done = 1'b0, sched_err_overrun = 1'b0;
  logic sched_err_model = 1'b0, sched_err_bind = 1'b0, col_retire = 1'b0;
  logic sched_err_stream = 1'b0;
  logic wdec_drop_valid = 1'b0;
  logic [15:0] wdec_drop_count = '0;
  logic [47:0] reg_slot_bytes;
  logic det_busy = 1'b0, det_evt_push = 1'b0, det_err_ovf = 1'b0, det_evt_model;
  logic [4:0] det_evt_count;
  logic [3:0] det_evt_class;
  logic [7:0] det_evt_score;

  tv_reg dut (.*);

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Mel table stand-in with a programmable read latency
  logic [31:0] mtab[512];
  int tab_latency = 3;
  int tab_writes = 0, tab_reads = 0;
  int tab_count = -1;
  logic [8:0] tab_read_addr;
  always @(posedge clk) begin
    mel_mtab_rvalid <= 1'b0;
    if (reg_mtab_wr) begin
      mtab[reg_mtab_addr] = reg_mtab_wdata;
      tab_writes++;
    end
    if (reg_mtab_rd) begin
      tab_reads++;
      tab_read_addr = reg_mtab_addr;
      tab_count = tab_latency - 1;
    end else if (tab_count > 0) begin
      tab_count--;
    end
    if (tab_count == 0) begin
      mel_mtab_rvalid <= 1'b1;
      mel_mtab_rdata  <= mtab[tab_read_addr];
      tab_count = -1;
    end else begin
      mel_mtab_rdata <= 32'($urandom());
    end
  end

  // DMA stand-in
  typedef struct {
    int kind;
    int a;
    int b;
    int c;
    int d;
  } request_t;
  request_t issued[$];
  int dma_delay = 5;
  bit dma_hold = 1'b0;
  int dma_status = 0;
  int dma_count = -1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_load_done <= 1'b0;
      dma_count = -1;
    end else begin
      dma_load_done <= 1'b0;
      if (reg_load_valid) begin
        if (dma_count >= 0) fail("load issued while another runs");
        issued.push_back('{1, reg_load_slot, reg_load_src, reg_load_bytes, 0});
        dma_count = dma_delay;
      end else if (dma_count > 0 && !dma_hold) begin
        dma_count--;
      end else if (dma_count == 0 && !dma_hold) begin
        dma_load_done   <= 1'b1;
        dma_load_status <= 4'(dma_status);
        dma_count = -1;
      end
    end
  end

  // Scheduler stand-in: an accepted bind becomes pending one cycle later
  logic [1:0] pending = '0;
  logic [1:0] pending_slot[2];
  logic [2:0] force_busy = '0;
  bit drop_pending = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (drop_pending) begin
      pending <= '0;
    end else if (reg_bind_valid) begin
      pending[reg_bind_model] <= 1'b1;
      pending_slot[reg_bind_model] <= reg_bind_slot;
      issued.push_back('{2, reg_bind_model, reg_bind_slot, reg_bind_chan, reg_bind_at_hop});
    end
  end
  assign sched_pending = pending;
  always @(*) begin
    sched_slot_busy = force_busy;
    for (int m = 0; m < 2; m++) begin
      if (sched_bound[m] && sched_model_slot[2*m+:2] != 2'd3)
        sched_slot_busy[sched_model_slot[2*m+:2]] = 1'b1;
      if (pending[m] && pending_slot[m] != 2'd3) sched_slot_busy[pending_slot[m]] = 1'b1;
    end
  end

  // Detection stand-in
  typedef struct {
    logic [31:0] hop;
    logic model;
    logic [3:0] class_index;
    logic [7:0] score;
  } event_t;
  event_t events[$];
  int pops = 0;
  always @(posedge clk) begin
    if (reg_thresh_valid) begin
      if (det_busy) fail("threshold written while det_busy");
      issued.push_back('{3, reg_thresh_model, reg_thresh_class, reg_thresh_on,
                         {reg_thresh_off, reg_thresh_refr}});
    end
    if (reg_evt_pop) begin
      pops++;
      if (events.size() == 0) fail("pop strobe with an empty event FIFO");
      else void'(events.pop_front());
    end
  end
  assign det_evt_count = 5'(events.size());
  assign det_evt_hop = events.size() > 0 ? events[0].hop : 32'($urandom());
  assign det_evt_model = events.size() > 0 ? events[0].model : 1'b0;
  assign det_evt_class = events.size() > 0 ? events[0].class_index : 4'd0;
  assign det_evt_score = events.size() > 0 ? events[0].score : 8'd0;

  // Loaded size per slot: the BYTES of the last load started into the slot,
  // shown from the cycle after its request
  int slot_size[3] = '{0, 0, 0};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_size = '{0, 0, 0};
    end else begin
      for (int s = 0; s < 3; s++)
        if (reg_slot_bytes[16*s+:16] != 16'(slot_size[s]))
          fail($sformatf("slot %0d size %0d, expected %0d", s, reg_slot_bytes[16*s+:16], slot_size[s]));
      if (reg_load_valid) slot_size[reg_load_slot] = reg_load_bytes;
    end
  end

  task automatic expect_sizes(int s0, int s1, int s2, string what);
    if (reg_slot_bytes != {16'(s2), 16'(s1), 16'(s0)})
      fail($sformatf("%s: slot sizes %0d/%0d/%0d, expected %0d/%0d/%0d", what,
                     reg_slot_bytes[15:0], reg_slot_bytes[31:16], reg_slot_bytes[47:32], s0, s1, s2));
  endtask

  // Strobe checks
  logic [3:0] strobes_prev = '0;
  always @(posedge clk) begin
    logic [3:0] strobes;
    strobes = {reg_load_valid, reg_bind_valid, reg_thresh_valid, reg_evt_pop};
    if (rst_n && cycle > 2 && (strobes & strobes_prev) != 0)
      fail($sformatf("strobe longer than a cycle (%b)", strobes & strobes_prev));
    strobes_prev <= strobes;
    if (!rst_n && cycle > 2 && (pready || irq)) fail("pready or irq high in reset");
  end

  // Hardware pulses placed in the access cycle of the next APB transfer
  typedef enum int {
    HookNone,
    HookEvent,
    HookOverrun,
    HookModel,
    HookStream
  } hook_t;
  hook_t hook = HookNone;

  task automatic pulse(hook_t which);
    case (which)
      HookEvent: det_evt_push = 1'b1;
      HookOverrun: sched_err_overrun = 1'b1;
      HookModel: sched_err_model = 1'b1;
      HookStream: sched_err_stream = 1'b1;
      default: ;
    endcase
  endtask

  task automatic unpulse();
    det_evt_push = 1'b0;
    sched_err_overrun = 1'b0;
    sched_err_model = 1'b0;
    sched_err_bind = 1'b0;
    sched_err_stream = 1'b0;
    det_err_ovf = 1'b0;
  endtask

  // APB transfer. Inputs change at the falling edge and outputs are sampled
  // a quarter period later, so the sampling never races the rising edge.
  int last_waits;
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'd0;
    pprot = 3'($urandom_range(7));
    @(negedge clk);
    penable = 1'b1;
    pulse(hook);
    last_waits = 0;
    #0.5;
    while (!pready) begin
      last_waits++;
      if (last_waits > 100) begin
        fail("PREADY never came");
        break;
      end
      @(negedge clk);
      #0.5;
    end
    rdata = prdata;
    err = pslverr;
    if (!write && ^prdata === 1'bx) fail("read data unknown");
    @(posedge clk);
    #0.1;
    unpulse();
    hook = HookNone;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                    bit expect_err = 0);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    if (err != expect_err) fail($sformatf("write %h: PSLVERR %b, expected %b", addr, err, expect_err));
    if (last_waits != 0) fail($sformatf("write %h took %0d wait states", addr, last_waits));
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb(1'b0, addr, 32'd0, 4'd0, data, err);
    if (err != expect_err) fail($sformatf("read %h: PSLVERR %b, expected %b", addr, err, expect_err));
    if (addr != RegTabData && last_waits != 0)
      fail($sformatf("read %h took %0d wait states", addr, last_waits));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what = "");
    logic [31:0] data;
    rd(addr, data);
    if (data !== value) fail($sformatf("%s reg %h = %h, expected %h", what, addr, data, value));
  endtask

  // Descriptor push through DESC0..DESC3 and DESC_PUSH
  task automatic push(int w0, int w1, int w2, int w3, bit expect_err = 0);
    wr(RegDesc0, w0);
    wr(RegDesc0 + 4, w1);
    wr(RegDesc0 + 8, w2);
    wr(RegDesc0 + 12, w3);
    wr(RegDescPush, $urandom(), 4'($urandom()), expect_err);
  endtask

  task automatic push_load(int slot, int src, int bytes, int irq_bit = 0, bit expect_err = 0);
    int w0, w1, w2, w3;
    tb_desc_load(slot, src, bytes, irq_bit, w0, w1, w2, w3);
    push(w0, w1, w2, w3, expect_err);
  endtask

  task automatic push_bind(int model, int slot, int chan, int replace, int at_hop,
                           int irq_bit = 0);
    int w0, w1, w2, w3;
    tb_desc_bind(model, slot, chan, replace, at_hop, irq_bit, w0, w1, w2, w3);
    push(w0, w1, w2, w3);
  endtask

  task automatic push_thresh(int model, int class_index, int on, int off, int refr,
                             int irq_bit = 0);
    int w0, w1, w2, w3;
    tb_desc_thresh(model, class_index, on, off, refr, irq_bit, w0, w1, w2, w3);
    push(w0, w1, w2, w3);
  endtask

  // Random byte-strobe writes against a model of one read-write register
  task automatic check_rw(logic [11:0] addr, logic [31:0] implemented);
    logic [31:0] model = 0;
    for (int k = 0; k < 8; k++) begin
      logic [31:0] value;
      logic [ 3:0] strb;
      logic [31:0] bytes;
      value = $urandom();
      strb  = (k == 0) ? 4'hF : 4'($urandom());
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      if (addr == RegCtrl) value[0] = 1'b0;
      wr(addr, value, strb);
      model = ((model & ~bytes) | (value & bytes)) & implemented;
      expect_reg(addr, model, "strobe");
      case (addr)
        RegCtrl: begin
          if (reg_preemph_en != model[1]) fail("reg_preemph_en");
          if (reg_zero_skip != model[2]) fail("reg_zero_skip");
        end
        RegPreemph: if (reg_preemph_coef != model[15:0]) fail("reg_preemph_coef");
        RegMelFloor: if (reg_mel_floor != model) fail("reg_mel_floor");
        RegMelCtrl: if (reg_mel_ctrl != model) fail("reg_mel_ctrl");
        RegMelScale: if (reg_mel_scale != model) fail("reg_mel_scale");
        RegDetCfg: if (reg_det_cfg != model) fail("reg_det_cfg");
        default: ;
      endcase
    end
  endtask

  // Random back-to-back traffic over the plain registers and the holes
  task automatic random_traffic(int count);
    logic [11:0] rw_addr[12] = '{RegCtrl, RegPreemph, RegIrqEnable, RegDesc0, RegDesc0 + 4,
                                 RegDesc0 + 8, RegDesc0 + 12, RegMelFloor, RegMelCtrl,
                                 RegMelScale, RegTabAddr, RegDetCfg};
    logic [31:0] rw_mask[12] = '{32'h6, 32'hFFFF, 32'h7, '1, '1, '1, '1, '1, '1, '1, 32'h1FF, '1};
    logic [31:0] model[12];
    logic [11:0] ro_addr[7] = '{RegId, RegErrFirst, RegDescDone, RegEventCount, RegHop, RegPerfHop,
                                RegPerfDrop};
    for (int r = 0; r < 12; r++) begin
      logic [31:0] data;
      rd(rw_addr[r], data);
      model[r] = data;
    end
    for (int k = 0; k < count; k++) begin
      int pick = $urandom_range(99);
      if (pick < 45) begin
        int r = $urandom_range(11);
        logic [31:0] value = $urandom();
        logic [3:0] strb = 4'($urandom());
        logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        value = value & rw_mask[r];
        wr(rw_addr[r], value, strb);
        model[r] = (model[r] & ~bytes) | (value & bytes);
      end else if (pick < 80) begin
        int r = $urandom_range(11);
        expect_reg(rw_addr[r], model[r], "random traffic");
      end else if (pick < 90) begin
        logic [31:0] data;
        rd(ro_addr[$urandom_range(6)], data);
        wr(ro_addr[$urandom_range(6)], $urandom());
      end else begin
        logic [11:0] hole = 12'h088 + 12'(4 * $urandom_range(989));
        logic [31:0] data;
        rd(hole, data, 1);
        if (data != 0) fail("hole read data");
        wr(hole, $urandom(), 4'hF, 1);
      end
    end
    if (tab_writes != 0 || issued.size() != 0 || pops != 0) fail("plain traffic caused side effects");
  endtask

  // Drop reports from the tv_wdec stand-in. drop_hop runs one hop of the
  // given length with random reports, reading PERF_DROPPED on the side, and
  // returns the testbench's own sum. With busy_at_done clear, sched_busy
  // falls with sched_hop_done as tv_sched drives it.
  longint unsigned drop_sum_wide;
  int busy_terms_drop;

  task automatic drop_hop(int cycles, bit busy_at_done, int unsigned previous,
                          output int unsigned sum, input logic [15:0] fixed = 16'h0);
    bit running = 1;
    drop_sum_wide = 0;
    busy_terms_drop = 0;
    @(posedge clk);
    sched_busy <= 1'b1;
    fork
      begin
        for (int k = 0; k < cycles; k++) begin
          bit valid = (k == cycles - 1) || (fixed != 0) || ($urandom_range(99) < 40);
          bit busy = (k == cycles - 1) ? busy_at_done : 1'b1;
          logic [15:0] count;
          case ($urandom_range(9))
            0: count = 16'h0;
            1: count = 16'hFFFF;
            default: count = 16'($urandom());
          endcase
          if (fixed != 0) count = fixed;
          wdec_drop_valid <= valid;
          wdec_drop_count <= count;
          col_retire <= valid;
          sched_busy <= busy;
          sched_hop_done <= (k == cycles - 1);
          @(posedge clk);
          if (valid && busy) begin
            drop_sum_wide += count;
            busy_terms_drop++;
          end
        end
        wdec_drop_valid <= 1'b0;
        col_retire <= 1'b0;
        sched_busy <= 1'b0;
        sched_hop_done <= 1'b0;
        running = 0;
      end
      begin
        while (running) begin
          logic [31:0] value;
          rd(RegPerfDrop, value);
          if (running && value !== previous)
            fail($sformatf("PERF_DROPPED %0d during a hop, expected %0d", value, previous));
        end
      end
    join
    sum = 32'(drop_sum_wide);
  endtask

  // Reports while no hop runs are not counted
  task automatic drop_idle(int cycles);
    repeat (cycles) begin
      wdec_drop_valid <= 1'b1;
      wdec_drop_count <= 16'($urandom());
      @(posedge clk);
    end
    wdec_drop_valid <= 1'b0;
  endtask

  // Completion bookkeeping from DESC_DONE
  int done_seen = 0;
  logic [10:0] err_model = '0;

  task automatic wait_done(int count, int last_status);
    logic [31:0] data;
    int n = 0;
    do begin
      rd(RegDescDone, data);
      n++;
    end while (data[15:0] != 16'(count) && n < 200);
    if (data[15:0] != 16'(count)) fail($sformatf("DESC_DONE count %0d, expected %0d", data[15:0], count));
    if (data[19:16] != 4'(last_status))
      fail($sformatf("DESC_DONE status %0d, expected %0d", data[19:16], last_status));
    done_seen = count;
  endtask

  // One descriptor, with its status and the request it must (or must not) issue
  task automatic one(int status, int kind);
    int issued_before = issued.size();
    wait_done(done_seen + 1, status);
    if (kind == 0 && issued.size() != issued_before) fail("rejected descriptor issued a request");
    if (kind != 0 && (issued.size() != issued_before + 1 || issued[$].kind != kind))
      fail($sformatf("descriptor did not issue request kind %0d", kind));
    if (status != 0) err_model[status] = 1'b1;
  endtask

  logic [31:0] data;
  int bad_sizes[6] = '{70, 64, 100, 0, 32776, 65528};
  int bad_ops[3] = '{0, 4, 15};
  int latencies[3] = '{1, 4, 9};

  initial begin
    void'($urandom(1220));
    for (int i = 0; i < 512; i++) mtab[i] = 32'($urandom());
    #0.1 rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // Access in the first cycle after reset
    rst_n <= 1'b1;
    rd(RegId, data);
    if (data != 32'h5456_4B31) fail($sformatf("ID %h", data));

    // Reset values
    expect_reg(RegCtrl, CtrlReset, "CTRL");
    if (!reg_zero_skip || reg_run || reg_preemph_en) fail("CTRL outputs after reset");
    expect_reg(RegPerfDrop, 0);
    expect_reg(RegPreemph, 0);
    expect_reg(RegStatus, 32'h0001_E000, "STATUS");
    expect_reg(RegIrqStatus, 0);
    expect_reg(RegIrqEnable, 0);
    expect_reg(RegErrStatus, 0);
    expect_reg(RegErrFirst, 0);
    expect_reg(RegDescDone, 0);
    expect_reg(RegEventCount, 0);
    expect_reg(RegEventHop, 0);
    expect_reg(RegEventInfo, 0);
    expect_reg(RegPerfHop, 0);
    expect_reg(RegPerfCol, 0);
    expect_reg(RegPerfOver, 0);
    expect_reg(RegMelFloor, 0);
    expect_reg(RegMelCtrl, 0);
    expect_reg(RegMelScale, 0);
    expect_reg(RegTabAddr, 0);
    expect_reg(RegDetCfg, 0);
    for (int i = 0; i < 4; i++) expect_reg(RegDesc0 + 12'(4 * i), 0);

    // Read-write registers with byte strobes
    check_rw(RegCtrl, 32'h7);
    check_rw(RegPreemph, 32'hFFFF);
    check_rw(RegIrqEnable, 32'h7);
    for (int i = 0; i < 4; i++) check_rw(RegDesc0 + 12'(4 * i), '1);
    check_rw(RegMelFloor, '1);
    check_rw(RegMelCtrl, '1);
    check_rw(RegMelScale, '1);
    check_rw(RegDetCfg, '1);
    wr(RegIrqEnable, 0);
    wr(RegCtrl, 32'h1);
    if (!reg_run) fail("reg_run not set");
    wr(RegCtrl, 32'h0);
    if (reg_run) fail("reg_run not cleared");

    // ZERO_SKIP on its own, and a RUN write that leaves it clear
    wr(RegCtrl, 32'h4);
    if (!reg_zero_skip || reg_run) fail("ZERO_SKIP write");
    expect_reg(RegCtrl, 32'h4, "ZERO_SKIP set");
    wr(RegCtrl, 32'h0, 4'h0);
    expect_reg(RegCtrl, 32'h4, "CTRL write without strobes");
    wr(RegCtrl, 32'hFFFF_FFF9);
    if (reg_zero_skip || !reg_run) fail("RUN write clears ZERO_SKIP");
    expect_reg(RegCtrl, 32'h1, "ZERO_SKIP cleared");
    wr(RegCtrl, 32'h0);

    // Read-only registers ignore writes
    wr(RegId, '1);
    wr(RegStatus, '1);
    wr(RegErrFirst, '1);
    wr(RegDescDone, '1);
    wr(RegEventCount, '1);
    wr(RegHop, '1);
    wr(RegPerfHop, '1);
    wr(RegPerfDrop, '1);
    expect_reg(RegId, 32'h5456_4B31);
    expect_reg(RegErrFirst, 0);
    expect_reg(RegDescDone, 0);
    expect_reg(RegPerfHop, 0);
    expect_reg(RegPerfDrop, 0);
    expect_reg(RegStatus, 32'h0001_E000, "STATUS");
    rd(RegDescPush, data);
    rd(RegEventPop, data);
    if (pops != 0) fail("EVENT_POP read popped");
    if (issued.size() != 0) fail("DESC_PUSH read pushed");

    // Unmapped addresses
    begin
      automatic logic [11:0] holes[10] = '{12'h038, 12'h03C, 12'h06C, 12'h078, 12'h07C, 12'h088, 12'hFFC,
                                 12'h085, 12'h006, 12'h800};
      wr(RegMelFloor, 32'h1234_5678);
      foreach (holes[i]) begin
        rd(holes[i], data, 1);
        if (data != 0) fail("unmapped read data not zero");
        wr(holes[i], '1, 4'hF, 1);
      end
      expect_reg(RegMelFloor, 32'h1234_5678, "after unmapped writes");
      expect_reg(RegCtrl, 0);
    end

    random_traffic(400);
    wr(RegCtrl, 0);
    wr(RegIrqEnable, 0);
    wr(RegTabAddr, 0);

    // Interrupt status, enable and W1C
    wr(RegIrqEnable, 32'h7);
    @(posedge clk);
    det_evt_push <= 1'b1;
    @(posedge clk);
    det_evt_push <= 1'b0;
    events.push_back('{32'd77, 1'b1, 4'd5, 8'd200});
    @(posedge clk);
    if (!irq) fail("irq low with EVENT set and enabled");
    expect_reg(RegIrqStatus, 32'h1);
    wr(RegIrqEnable, 32'h6);
    @(posedge clk);
    if (irq) fail("irq high with EVENT disabled");
    wr(RegIrqEnable, 32'h7);
    wr(RegIrqStatus, 32'h1, 4'h0);
    expect_reg(RegIrqStatus, 32'h1, "W1C with no strobe");
    wr(RegIrqStatus, 32'h1);
    expect_reg(RegIrqStatus, 32'h0, "W1C");
    @(posedge clk);
    if (irq) fail("irq high after clear");
    wr(RegIrqStatus, 32'h1);
    hook = HookEvent;
    events.push_back('{32'd78, 1'b0, 4'd2, 8'd99});
    wr(RegIrqStatus, 32'h1);
    expect_reg(RegIrqStatus, 32'h1, "set against clear");
    wr(RegIrqStatus, 32'h7);

    // Event FIFO reads and pop
    expect_reg(RegEventCount, 2);
    expect_reg(RegEventHop, 77);
    expect_reg(RegEventInfo, 32'h8000_15C8, "EVENT_INFO");
    wr(RegEventPop, 0, 4'h0);
    expect_reg(RegEventCount, 1);
    if (pops != 1) fail($sformatf("pop count %0d", pops));
    expect_reg(RegEventHop, 78);
    expect_reg(RegEventInfo, 32'h8000_0263, "EVENT_INFO");
    wr(RegEventPop, '1);
    expect_reg(RegEventCount, 0);
    expect_reg(RegEventInfo, 0);
    expect_reg(RegEventHop, 0);
    wr(RegEventPop, '1);
    if (pops != 2) fail("pop on an empty FIFO reached tv_det");

    // Error status, first error and overrun count
    wr(RegIrqStatus, 32'h7);
    @(posedge clk);
    sched_err_overrun <= 1'b1;
    @(posedge clk);
    sched_err_overrun <= 1'b0;
    sched_err_model <= 1'b1;
    @(posedge clk);
    sched_err_model <= 1'b0;
    expect_reg(RegErrStatus, 32'h180);
    expect_reg(RegErrFirst, 32'h8000_0007);
    expect_reg(RegIrqStatus, 32'h4);
    expect_reg(RegPerfOver, 1);
    wr(RegErrStatus, 32'h80);
    expect_reg(RegErrFirst, 32'h8000_0007, "first after partial clear");
    wr(RegErrStatus, 32'h100);
    expect_reg(RegErrStatus, 0);
    expect_reg(RegErrFirst, 0, "first after full clear");
    sched_err_bind <= 1'b1;
    det_err_ovf <= 1'b1;
    @(posedge clk);
    sched_err_bind <= 1'b0;
    det_err_ovf <= 1'b0;
    expect_reg(RegErrStatus, 32'h220);
    expect_reg(RegErrFirst, 32'h8000_0005, "lowest of two at once");
    hook = HookOverrun;
    wr(RegErrStatus, 32'h220);
    expect_reg(RegErrStatus, 32'h80, "clear against raise");
    expect_reg(RegErrFirst, 32'h8000_0007, "first after clear against raise");
    expect_reg(RegPerfOver, 2);
    hook = HookModel;
    wr(RegErrStatus, 32'h100);
    expect_reg(RegErrStatus, 32'h180, "raise against clear of the same bit");
    wr(RegErrStatus, '1);
    expect_reg(RegErrStatus, 0);
    wr(RegIrqStatus, 32'h7);

    // STREAM_BAD (code 10)
    @(posedge clk);
    if (irq) fail("irq high before STREAM_BAD");
    sched_err_stream <= 1'b1;
    @(posedge clk);
    sched_err_stream <= 1'b0;
    @(posedge clk);
    if (!irq) fail("irq low after STREAM_BAD with ERROR enabled");
    expect_reg(RegErrStatus, 32'h400, "STREAM_BAD bit");
    expect_reg(RegErrFirst, 32'h8000_000A, "STREAM_BAD first");
    expect_reg(RegIrqStatus, 32'h4, "ERROR after STREAM_BAD");
    wr(RegErrStatus, 32'h400, 4'h1);
    expect_reg(RegErrStatus, 32'h400, "STREAM_BAD clear without its strobe");
    wr(RegErrStatus, 32'h400);
    expect_reg(RegErrStatus, 0, "STREAM_BAD W1C");
    expect_reg(RegErrFirst, 0, "first after STREAM_BAD clear");
    sched_err_stream <= 1'b1;
    sched_err_model <= 1'b1;
    @(posedge clk);
    sched_err_stream <= 1'b0;
    sched_err_model <= 1'b0;
    expect_reg(RegErrStatus, 32'h500, "STREAM_BAD with MODEL_BAD");
    expect_reg(RegErrFirst, 32'h8000_0008, "MODEL_BAD before STREAM_BAD");
    hook = HookStream;
    wr(RegErrStatus, 32'h400);
    expect_reg(RegErrStatus, 32'h500, "STREAM_BAD raise against its clear");
    wr(RegErrStatus, 32'h100);
    expect_reg(RegErrFirst, 32'h8000_0008, "first kept while STREAM_BAD stays");
    hook = HookStream;
    wr(RegErrStatus, 32'h400);
    expect_reg(RegErrStatus, 32'h400, "STREAM_BAD raised as the status clears");
    expect_reg(RegErrFirst, 32'h8000_000A, "STREAM_BAD first after a full clear");
    wr(RegErrStatus, '1);
    expect_reg(RegErrStatus, 0);
    wr(RegIrqStatus, 32'h7);
    expect_sizes(0, 0, 0, "after reset");

    // Descriptor checks, one at a time
    dma_slot_valid = 3'b011;
    sched_bound = 2'b01;
    sched_model_slot = 4'b1100;
    dma_delay = 4;
    push_load(3, 32'h1000, 72);
    one(1, 0);
    push_load(2, 32'h1004, 72);
    one(1, 0);
    foreach (bad_sizes[i]) begin
      push_load(2, 32'h1000, bad_sizes[i]);
      one(1, 0);
    end
    push_load(0, 32'h1000, 72);
    one(2, 0);
    expect_sizes(0, 0, 0, "after rejected loads");
    dma_status = 0;
    wr(RegIrqStatus, 32'h7);
    push_load(2, 32'h2000, 72, 1);
    one(0, 1);
    if (issued[$].a != 2 || issued[$].b != 32'h2000 || issued[$].c != 72) fail("load fields");
    expect_sizes(0, 0, 72, "after a load into slot 2");
    expect_reg(RegIrqStatus, 32'h2, "DONE after IRQ load");
    wr(RegIrqStatus, 32'h2);
    dma_status = 3;
    push_load(2, 32'h0002_0000, 32768);
    one(3, 1);
    if (issued[$].c != 32768) fail("32768-byte load size");
    expect_sizes(0, 0, 32768, "after a failed 32768-byte load");
    dma_status = 4;
    push_load(1, 32'h3000, 1024);
    one(4, 1);
    expect_sizes(0, 1024, 32768, "after a load into slot 1");
    dma_status = 0;
    push_bind(1, 2, 0, 0, 100, 1);
    one(5, 0);
    expect_reg(RegIrqStatus, 32'h6, "DONE and ERROR after failed bind");
    push_bind(1, 1, 1, 0, 32'h1234_5678);
    one(0, 2);
    if (issued[$].a != 1 || issued[$].b != 1 || issued[$].c != 1 || issued[$].d != 32'h1234_5678)
      fail("bind fields");
    push_load(1, 32'h1000, 72);
    one(2, 0);
    expect_sizes(0, 1024, 32768, "after a busy load into slot 1");
    push_bind(1, 1, 0, 0, 5);
    one(6, 0);
    push_bind(1, 3, 0, 1, 6);
    one(0, 2);
    push_bind(0, 3, 0, 0, 0);
    one(0, 2);
    push_bind(0, 2, 0, 1, 0);
    one(5, 0);
    push_thresh(0, 1, 100, 101, 0);
    one(1, 0);
    det_busy = 1'b1;
    push_thresh(1, 3, 180, 120, 20);
    repeat (30) @(posedge clk);
    expect_reg(RegStatus, 32'h0001_9B13 | (1 << 4) | (1 << 8), "STATUS while waiting");
    det_busy <= 1'b0;
    one(0, 3);
    if (issued[$].a != 1 || issued[$].b != 3 || issued[$].c != 180 || issued[$].d != {8'd120, 8'd20})
      fail("threshold fields");
    foreach (bad_ops[i]) begin
      push(bad_ops[i], 0, 0, 0);
      one(1, 0);
    end
    expect_reg(RegErrStatus, {21'd0, err_model}, "ERR_STATUS after descriptors");
    expect_reg(RegErrFirst, 32'h8000_0001);
    wr(RegErrStatus, '1);

    // Full queue and execution order
    @(posedge clk);
    drop_pending <= 1'b1;
    @(posedge clk);
    drop_pending <= 1'b0;
    sched_bound = '0;
    sched_model_slot = 4'hF;
    dma_hold = 1'b1;
    begin
      automatic int issued_before = issued.size();
      for (int k = 0; k < 8; k++) begin
        if (k % 2 == 0) push_load(2, 32'h1_0000 + 8 * k, 72 + 8 * k);
        else push_thresh(k % 2, k, 200, 10 * k, k);
      end
      expect_reg(RegStatus, 32'h0001_E003 | (8 << 4) | (1 << 8), "STATUS with a full queue");
      push_load(2, 32'h5000, 72, 0, 1);
      dma_hold = 1'b0;
      wait_done(done_seen + 8, 0);
      if (issued.size() != issued_before + 8) fail("not every queued descriptor ran");
      for (int k = 0; k < 8 && issued_before + k < issued.size(); k++) begin
        if (k % 2 == 0 && (issued[issued_before+k].kind != 1 || issued[issued_before+k].b != 32'h1_0000 + 8 * k))
          fail($sformatf("descriptor %0d out of order", k));
        if (k % 2 == 1 && (issued[issued_before+k].kind != 3 || issued[issued_before+k].b != k))
          fail($sformatf("descriptor %0d out of order", k));
      end
      expect_reg(RegStatus, 32'h0001_E003, "STATUS after the queue drained");
    end

    // Performance counters and hop
    mel_hop = 32'd4321;
    expect_reg(RegHop, 4321);
    begin
      automatic int busy_terms = 0;
      sched_busy <= 1'b1;
      for (int k = 0; k < 200; k++) begin
        automatic bit retire = $urandom_range(1);
        col_retire <= retire;
        if (k == 199) begin
          sched_hop_done <= 1'b1;
          sched_hop_cycles <= 32'd12345;
        end
        @(posedge clk);
        busy_terms += retire;
      end
      sched_hop_done <= 1'b0;
      sched_busy <= 1'b0;
      repeat (20) begin
        col_retire <= 1'b1;
        @(posedge clk);
      end
      col_retire <= 1'b0;
      expect_reg(RegPerfHop, 12345);
      expect_reg(RegPerfCol, busy_terms, "PERF_COL_BUSY");
    end

    // Dropped weights. A report in the cycle of sched_hop_done counts in the
    // hop that ends, as col_retire does, as long as sched_busy is still high.
    begin
      automatic int unsigned last_hop = 0;
      automatic int unsigned sum = 0;
      drop_hop(300, 1'b1, 0, sum);
      expect_reg(RegPerfDrop, sum, "PERF_DROPPED, report with the hop done");
      last_hop = sum;
      drop_idle(40);
      expect_reg(RegPerfDrop, last_hop, "PERF_DROPPED after reports between hops");
      drop_hop(300, 1'b0, last_hop, sum);
      expect_reg(RegPerfDrop, sum, "PERF_DROPPED, busy falling with the hop done");
      last_hop = sum;
      drop_hop(2, 1'b1, last_hop, sum);
      expect_reg(RegPerfDrop, sum, "PERF_DROPPED of a two-cycle hop");
      last_hop = sum;
      drop_hop(70000, 1'b1, last_hop, sum, 16'hFFFF);
      if (drop_sum_wide <= 64'h1_0000_0000) fail("PERF_DROPPED wrap not reached");
      expect_reg(RegPerfDrop, sum, "PERF_DROPPED after wrapping");
      expect_reg(RegPerfCol, busy_terms_drop, "PERF_COL_BUSY beside the drop reports");
    end

    // Mel table port
    wr(RegTabAddr, 510);
    if (reg_mtab_addr != 9'd510) fail("reg_mtab_addr");
    wr(RegTabData, 32'hAAAA_0001, 4'h1);
    wr(RegTabData, 32'hAAAA_0002);
    wr(RegTabData, 32'hAAAA_0003);
    expect_reg(RegTabAddr, 1, "table address after wrap");
    if (mtab[510] != 32'hAAAA_0001 || mtab[511] != 32'hAAAA_0002 || mtab[0] != 32'hAAAA_0003)
      fail($sformatf("table writes landed wrong: %h %h %h", mtab[510], mtab[511], mtab[0]));
    wr(RegTabAddr, 509);
    foreach (latencies[i]) begin
      tab_latency = latencies[i];
      rd(RegTabData, data);
      if (data != mtab[509+i]) fail($sformatf("table read %0d = %h", 509 + i, data));
      if (last_waits < latencies[i] + 1) fail($sformatf("only %0d wait states", last_waits));
    end
    expect_reg(RegTabAddr, 0);
    if (tab_writes != 3 || tab_reads != 3) fail("table strobe count");
    wr(RegCtrl, 1);
    wr(RegTabData, 32'h5555_5555, 4'hF, 1);
    rd(RegTabData, data, 1);
    if (data != 0) fail("locked table read returned data");
    if (last_waits != 0) fail("locked table read waited");
    expect_reg(RegTabAddr, 0, "address after locked accesses");
    wr(RegTabAddr, 7);
    expect_reg(RegTabAddr, 7, "table address writable while running");
    if (tab_writes != 3 || tab_reads != 3) fail("locked access reached the table");
    wr(RegCtrl, 0);

    // Reset with a load running and the queue busy, then an access at once
    dma_hold = 1'b1;
    wr(RegIrqEnable, 32'h7);
    push_load(2, 32'h1000, 72);
    push_load(2, 32'h2000, 72);
    det_evt_push <= 1'b1;
    @(posedge clk);
    det_evt_push <= 1'b0;
    if (!irq) @(posedge clk);
    if (!irq) fail("irq not raised issued_before reset");
    rst_n <= 1'b0;
    events.delete();
    repeat (3) @(posedge clk);
    dma_hold = 1'b0;
    rst_n <= 1'b1;
    rd(RegStatus, data);
    if (data[8:4] != 0) fail("queue not empty after reset");
    expect_sizes(0, 0, 0, "after a reset");
    expect_reg(RegDescDone, 0);
    expect_reg(RegIrqStatus, 0);
    expect_reg(RegIrqEnable, 0);
    expect_reg(RegCtrl, CtrlReset, "CTRL after a reset");
    expect_reg(RegPerfDrop, 0, "PERF_DROPPED after a reset");
    done_seen = 0;
    push_load(2, 32'h3000, 80);
    one(0, 1);
    expect_sizes(0, 0, 80, "after the first load past reset");

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
