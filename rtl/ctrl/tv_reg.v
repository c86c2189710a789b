// APB4 register file of Tarvisio-KWS.
// Every access completes in its first access cycle except a MEL_TAB_DATA
// read, which waits for tv_mel. Status bits set by hardware win over an APB
// clear in the same cycle. Descriptors go to tv_reg_dispatch, which runs
// them in order against tv_dma, tv_sched and tv_det.
module tv_reg (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq,
    reg_run,
    reg_preemph_en,
    reg_zero_skip,
    reg_preemph_coef,
    reg_mel_floor,
    reg_mel_ctrl,
    reg_mel_scale,
    reg_mtab_wr,
    reg_mtab_rd,
    reg_mtab_addr,
    reg_mtab_wdata,
    mel_mtab_rdata,
    mel_mtab_rvalid,
    reg_det_cfg,
    mel_hop,
    reg_load_valid,
    reg_load_slot,
    reg_load_src,
    reg_load_bytes,
    dma_load_done,
    dma_load_status,
    dma_slot_valid,
    reg_slot_bytes,
    reg_bind_valid,
    reg_bind_model,
    reg_bind_slot,
    reg_bind_chan,
    reg_bind_at_hop,
    sched_bound,
    sched_pending,
    sched_model_slot,
    sched_slot_busy,
    sched_busy,
    sched_hop_done,
    sched_hop_cycles,
    sched_err_overrun,
    sched_err_model,
    sched_err_bind,
    sched_err_stream,
    col_retire,
    wdec_drop_valid,
    wdec_drop_count,
    reg_thresh_valid,
    reg_thresh_model,
    reg_thresh_class,
    reg_thresh_on,
    reg_thresh_off,
    reg_thresh_refr,
    det_busy,
    reg_evt_pop,
    det_evt_push,
    det_err_ovf,
    det_evt_count,
    det_evt_hop,
    det_evt_model,
    det_evt_class,
    det_evt_score
);

  `include "tv_defs.vh"
  `include "tv_reg_defs.vh"

  input wire clk;
  input wire rst_n;

  // APB4 completer
  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output reg [31:0] prdata;
  output wire pslverr;
  output reg irq;

  // Configuration
  output wire reg_run;
  output wire reg_preemph_en;
  output wire reg_zero_skip;
  output wire [15:0] reg_preemph_coef;
  output wire [31:0] reg_mel_floor;
  output wire [31:0] reg_mel_ctrl;
  output wire [31:0] reg_mel_scale;
  output reg reg_mtab_wr;
  output reg reg_mtab_rd;
  output wire [TV_MEL_TAB_ADDR_W-1:0] reg_mtab_addr;
  output reg [31:0] reg_mtab_wdata;
  input wire [31:0] mel_mtab_rdata;
  input wire mel_mtab_rvalid;
  output wire [31:0] reg_det_cfg;
  input wire [TV_HOP_W-1:0] mel_hop;

  // Loads
  output wire reg_load_valid;
  output wire [TV_SLOT_W-1:0] reg_load_slot;
  output wire [TV_AXI_ADDR_W-1:0] reg_load_src;
  output wire [TV_BYTES_W-1:0] reg_load_bytes;
  input wire dma_load_done;
  input wire [TV_ERR_W-1:0] dma_load_status;
  input wire [TV_SLOTS-1:0] dma_slot_valid;
  output wire [TV_SLOTS*TV_BYTES_W-1:0] reg_slot_bytes;

  // Binds and scheduler status
  output wire reg_bind_valid;
  output wire reg_bind_model;
  output wire [TV_SLOT_W-1:0] reg_bind_slot;
  output wire reg_bind_chan;
  output wire [TV_HOP_W-1:0] reg_bind_at_hop;
  input wire [TV_MODELS-1:0] sched_bound;
  input wire [TV_MODELS-1:0] sched_pending;
  input wire [2*TV_SLOT_W-1:0] sched_model_slot;
  input wire [TV_SLOTS-1:0] sched_slot_busy;
  input wire sched_busy;
  input wire sched_hop_done;
  input wire [31:0] sched_hop_cycles;
  input wire sched_err_overrun;
  input wire sched_err_model;
  input wire sched_err_bind;
  input wire sched_err_stream;
  input wire col_retire;
  input wire wdec_drop_valid;
  input wire [TV_DROP_COUNT_W-1:0] wdec_drop_count;

  // Thresholds and events
  output wire reg_thresh_valid;
  output wire reg_thresh_model;
  output wire [TV_CLASS_W-1:0] reg_thresh_class;
  output wire [TV_SCORE_W-1:0] reg_thresh_on;
  output wire [TV_SCORE_W-1:0] reg_thresh_off;
  output wire [TV_REFR_W-1:0] reg_thresh_refr;
  input wire det_busy;
  output reg reg_evt_pop;
  input wire det_evt_push;
  input wire det_err_ovf;
  input wire [TV_EVENT_COUNT_W-1:0] det_evt_count;
  input wire [TV_HOP_W-1:0] det_evt_hop;
  input wire det_evt_model;
  input wire [TV_CLASS_W-1:0] det_evt_class;
  input wire [TV_SCORE_W-1:0] det_evt_score;

  // Registers
  reg  [                  2:0] ctrl;
  reg  [                 15:0] preemph;
  reg  [         TV_IRQ_W-1:0] irq_status;
  reg  [         TV_IRQ_W-1:0] irq_enable;
  reg  [     TV_ERR_COUNT-1:0] err_status;
  reg  [         TV_ERR_W-1:0] err_first_code;
  reg                          err_first_valid;
  reg  [                 31:0] desc_word                                                  [0:3];
  reg  [                 15:0] done_count;
  reg  [         TV_ERR_W-1:0] done_last_status;
  reg  [                 31:0] perf_hop_cycles;
  reg  [                 31:0] perf_col_busy;
  reg  [                 31:0] col_busy_count;
  reg  [                 31:0] perf_overruns;
  reg  [                 31:0] perf_dropped;
  reg  [                 31:0] dropped_count;
  reg  [                 31:0] mel_floor;
  reg  [                 31:0] mel_ctrl;
  reg  [                 31:0] mel_scale;
  reg  [TV_MEL_TAB_ADDR_W-1:0] mtab_addr;
  reg  [                 31:0] det_cfg;
  reg                          apb_live;
  reg  [                  1:0] mtab_state;
  reg  [                 31:0] mtab_rdata;

  // Dispatcher
  wire                         push_ready;
  wire [  TV_DESC_LEVEL_W-1:0] queue_level;
  wire                         desc_busy;
  wire                         done_valid;
  wire [         TV_ERR_W-1:0] done_status;
  wire                         done_irq;

  // APB phases
  wire                         access = psel && penable;

  // PPROT is not used
  wire                         unused_pprot = ^pprot;

  // Address decode
  wire                         is_tab_data = (paddr == TV_REG_MEL_TAB_DATA);
  wire                         is_push = (paddr == TV_REG_DESC_PUSH);
  wire                         is_pop = (paddr == TV_REG_EVENT_POP);
  wire                         tab_locked = is_tab_data && ctrl[TV_CTRL_RUN];
  wire                         tab_read = access && !pwrite && is_tab_data && !tab_locked;

  reg                          mapped;
  reg  [                 31:0] read_value;

  always @(*) begin
    mapped = 1'b1;
    read_value = 32'd0;
    case (paddr)
      TV_REG_ID: read_value = TV_ID_VALUE;
      TV_REG_CTRL: read_value = {29'd0, ctrl};
      TV_REG_PREEMPH: read_value = {16'd0, preemph};
      TV_REG_STATUS:
      read_value = {
        15'd0,
        sched_model_slot[3:2],
        sched_model_slot[1:0],
        sched_pending,
        sched_bound,
        desc_busy,
        queue_level,
        sched_busy,
        dma_slot_valid
      };
      TV_REG_IRQ_STATUS: read_value = {29'd0, irq_status};
      TV_REG_IRQ_ENABLE: read_value = {29'd0, irq_enable};
      TV_REG_ERR_STATUS: read_value = {{(32 - TV_ERR_COUNT) {1'b0}}, err_status};
      TV_REG_ERR_FIRST: read_value = {err_first_valid, 27'd0, err_first_code};
      TV_REG_DESC0: read_value = desc_word[0];
      TV_REG_DESC1: read_value = desc_word[1];
      TV_REG_DESC2: read_value = desc_word[2];
      TV_REG_DESC3: read_value = desc_word[3];
      TV_REG_DESC_PUSH: read_value = 32'd0;
      TV_REG_DESC_DONE: read_value = {12'd0, done_last_status, done_count};
      TV_REG_EVENT_COUNT: read_value = {27'd0, det_evt_count};
      TV_REG_EVENT_HOP: read_value = (det_evt_count != 5'd0) ? det_evt_hop : 32'd0;
      TV_REG_EVENT_INFO:
      read_value = (det_evt_count != 5'd0) ?
          {1'b1, 18'd0, det_evt_model, det_evt_class, det_evt_score} : 32'd0;
      TV_REG_EVENT_POP: read_value = 32'd0;
      TV_REG_HOP: read_value = mel_hop;
      TV_REG_PERF_HOP_CYCLES: read_value = perf_hop_cycles;
      TV_REG_PERF_COL_BUSY: read_value = perf_col_busy;
      TV_REG_PERF_OVERRUNS: read_value = perf_overruns;
      TV_REG_PERF_DROPPED: read_value = perf_dropped;
      TV_REG_MEL_FLOOR: read_value = mel_floor;
      TV_REG_MEL_CTRL: read_value = mel_ctrl;
      TV_REG_MEL_SCALE: read_value = mel_scale;
      TV_REG_MEL_TAB_ADDR: read_value = {23'd0, mtab_addr};
      TV_REG_MEL_TAB_DATA: read_value = tab_locked ? 32'd0 : mtab_rdata;
      TV_REG_DET_CFG: read_value = det_cfg;
      default: mapped = 1'b0;
    endcase
  end

  // Transfer completion
  wire tab_waiting = tab_read && (mtab_state != TV_MTAB_DONE);
  assign pready = apb_live && !tab_waiting;
  wire commit = access && pready;
  wire write = commit && pwrite;
  wire slave_error = !mapped || tab_locked || (pwrite && is_push && !push_ready);
  assign pslverr = commit && slave_error;

  always @(*) begin
    prdata = 32'd0;
    if (access && !pwrite && mapped) begin
      prdata = read_value;
    end
  end

  // Write strobes
  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [TV_ERR_COUNT-1:0] clear_bits = pwdata[TV_ERR_COUNT-1:0] & byte_mask[TV_ERR_COUNT-1:0];

  // Byte-wise merge with the addressed register's current value
  wire [31:0] written = (read_value & ~byte_mask) | (pwdata & byte_mask);

  wire write_ok = write && !slave_error;
  wire write_irq_status = write_ok && (paddr == TV_REG_IRQ_STATUS);
  wire write_irq_enable = write_ok && (paddr == TV_REG_IRQ_ENABLE);
  wire write_err_status = write_ok && (paddr == TV_REG_ERR_STATUS);
  wire write_tab_addr = write_ok && (paddr == TV_REG_MEL_TAB_ADDR);
  wire write_tab_data = write_ok && is_tab_data;
  wire push_desc = write_ok && is_push;
  wire pop_event = write_ok && is_pop && (det_evt_count != 5'd0);

  // Error sources
  wire [15:0] done_code_bit = 16'd1 << done_status;
  wire [TV_ERR_COUNT-1:0] raised;

  assign raised[0] = 1'b0;
  assign raised[TV_ERR_DESC_BAD] = done_valid && done_code_bit[TV_ERR_DESC_BAD];
  assign raised[TV_ERR_LOAD_BUSY] = done_valid && done_code_bit[TV_ERR_LOAD_BUSY];
  assign raised[TV_ERR_LOAD_AXI] = done_valid && done_code_bit[TV_ERR_LOAD_AXI];
  assign raised[TV_ERR_LOAD_CRC] = done_valid && done_code_bit[TV_ERR_LOAD_CRC];
  assign raised[TV_ERR_BIND_INVALID] = (done_valid && done_code_bit[TV_ERR_BIND_INVALID]) ||
      sched_err_bind;
  assign raised[TV_ERR_BIND_PENDING] = done_valid && done_code_bit[TV_ERR_BIND_PENDING];
  assign raised[TV_ERR_OVERRUN] = sched_err_overrun;
  assign raised[TV_ERR_MODEL_BAD] = sched_err_model;
  assign raised[TV_ERR_EVENT_OVF] = det_err_ovf;
  assign raised[TV_ERR_STREAM_BAD] = sched_err_stream;

  // Lowest raised code
  reg [TV_ERR_W-1:0] raised_code;
  integer code;

  always @(*) begin
    raised_code = TV_ERR_NONE;
    for (code = TV_ERR_COUNT - 1; code > 0; code = code - 1) begin
      if (raised[code]) begin
        raised_code = code[TV_ERR_W-1:0];
      end
    end
  end

  // Sticky status, clear first, then set
  wire [TV_ERR_COUNT-1:0] err_cleared =
      err_status & ~(write_err_status ? clear_bits : {TV_ERR_COUNT{1'b0}});
  wire [TV_ERR_COUNT-1:0] err_next = err_cleared | raised;

  wire [TV_IRQ_W-1:0] irq_set = {
    raised != {TV_ERR_COUNT{1'b0}}, done_valid && done_irq, det_evt_push
  };
  wire [TV_IRQ_W-1:0] irq_status_next =
      (irq_status & ~(write_irq_status ? clear_bits[TV_IRQ_W-1:0] : {TV_IRQ_W{1'b0}})) | irq_set;
  wire [TV_IRQ_W-1:0] irq_enable_next = write_irq_enable ? written[TV_IRQ_W-1:0] : irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_live <= 1'b0;
      irq_status <= {TV_IRQ_W{1'b0}};
      irq_enable <= {TV_IRQ_W{1'b0}};
      irq <= 1'b0;
      err_status <= {TV_ERR_COUNT{1'b0}};
      err_first_code <= TV_ERR_NONE;
      err_first_valid <= 1'b0;
    end else begin
      apb_live <= 1'b1;
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
      err_status <= err_next;
      if (err_cleared == {TV_ERR_COUNT{1'b0}}) begin
        err_first_valid <= (raised != {TV_ERR_COUNT{1'b0}});
        err_first_code  <= raised_code;
      end
    end
  end

  // Configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= TV_CTRL_RESET;
      preemph <= 16'd0;
      mel_floor <= TV_MEL_FLOOR_RESET;
      mel_ctrl <= TV_MEL_CTRL_RESET;
      mel_scale <= TV_MEL_SCALE_RESET;
      det_cfg <= TV_DET_CFG_RESET;
      desc_word[0] <= 32'd0;
      desc_word[1] <= 32'd0;
      desc_word[2] <= 32'd0;
      desc_word[3] <= 32'd0;
    end else if (write_ok) begin
      case (paddr)
        TV_REG_CTRL: ctrl <= written[2:0];
        TV_REG_PREEMPH: preemph <= written[15:0];
        TV_REG_MEL_FLOOR: mel_floor <= written;
        TV_REG_MEL_CTRL: mel_ctrl <= written;
        TV_REG_MEL_SCALE: mel_scale <= written;
        TV_REG_DET_CFG: det_cfg <= written;
        TV_REG_DESC0: desc_word[0] <= written;
        TV_REG_DESC1: desc_word[1] <= written;
        TV_REG_DESC2: desc_word[2] <= written;
        TV_REG_DESC3: desc_word[3] <= written;
        default: ;
      endcase
    end
  end

  assign reg_run = ctrl[TV_CTRL_RUN];
  assign reg_preemph_en = ctrl[TV_CTRL_PREEMPH_EN];
  assign reg_zero_skip = ctrl[TV_CTRL_ZERO_SKIP];
  assign reg_preemph_coef = preemph;
  assign reg_mel_floor = mel_floor;
  assign reg_mel_ctrl = mel_ctrl;
  assign reg_mel_scale = mel_scale;
  assign reg_det_cfg = det_cfg;
  assign reg_mtab_addr = mtab_addr;

  // Mel table port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtab_state <= TV_MTAB_IDLE;
      mtab_rdata <= 32'd0;
      mtab_addr <= {TV_MEL_TAB_ADDR_W{1'b0}};
      reg_mtab_wr <= 1'b0;
      reg_mtab_rd <= 1'b0;
      reg_mtab_wdata <= 32'd0;
    end else begin
      reg_mtab_wr <= write_tab_data;
      reg_mtab_rd <= 1'b0;
      if (write_tab_data) begin
        reg_mtab_wdata <= pwdata;
      end

      case (mtab_state)
        TV_MTAB_IDLE: begin
          if (tab_read) begin
            reg_mtab_rd <= 1'b1;
            mtab_state  <= TV_MTAB_WAIT;
          end
        end
        TV_MTAB_WAIT: begin
          if (mel_mtab_rvalid) begin
            mtab_rdata <= mel_mtab_rdata;
            mtab_state <= TV_MTAB_DONE;
          end
        end
        default: begin
          if (commit) begin
            mtab_state <= TV_MTAB_IDLE;
          end
        end
      endcase

      // The address steps after the write strobe has left, so tv_mel sees
      // the address that was current when the access was made.
      if (write_tab_addr) begin
        mtab_addr <= written[TV_MEL_TAB_ADDR_W-1:0];
      end else if (reg_mtab_wr || (mtab_state == TV_MTAB_DONE && commit)) begin
        mtab_addr <= mtab_addr + 1'b1;
      end
    end
  end

  // Size of the last load started into each slot
  // A load marks its slot invalid until it succeeds, so the size recorded
  // here belongs to the image that a valid slot holds.
  reg [TV_BYTES_W-1:0] slot_bytes[0:TV_SLOTS-1];
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < TV_SLOTS; slot = slot + 1) begin
        slot_bytes[slot] <= {TV_BYTES_W{1'b0}};
      end
    end else if (reg_load_valid) begin
      slot_bytes[reg_load_slot] <= reg_load_bytes;
    end
  end

  assign reg_slot_bytes = {slot_bytes[2], slot_bytes[1], slot_bytes[0]};

  // Event pop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_evt_pop <= 1'b0;
    end else begin
      reg_evt_pop <= pop_event;
    end
  end

  // Completion record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count <= 16'd0;
      done_last_status <= TV_ERR_NONE;
    end else if (done_valid) begin
      done_count <= done_count + 1'b1;
      done_last_status <= done_status;
    end
  end

  // Performance counters
  wire [31:0] col_busy_next = col_busy_count + {31'd0, col_retire && sched_busy};
  wire [31:0] dropped_next = dropped_count +
      ((wdec_drop_valid && sched_busy) ? {{(32 - TV_DROP_COUNT_W) {1'b0}}, wdec_drop_count} : 32'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_hop_cycles <= 32'd0;
      perf_col_busy   <= 32'd0;
      col_busy_count  <= 32'd0;
      perf_dropped    <= 32'd0;
      dropped_count   <= 32'd0;
      perf_overruns   <= 32'd0;
    end else begin
      if (sched_hop_done) begin
        perf_hop_cycles <= sched_hop_cycles;
        perf_col_busy   <= col_busy_next;
        col_busy_count  <= 32'd0;
        perf_dropped    <= dropped_next;
        dropped_count   <= 32'd0;
      end else begin
        col_busy_count <= col_busy_next;
        dropped_count  <= dropped_next;
      end
      if (sched_err_overrun) begin
        perf_overruns <= perf_overruns + 1'b1;
      end
    end
  end

  tv_reg_dispatch u_dispatch (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_desc),
      .push_ready      (push_ready),
      .push_data       ({desc_word[3], desc_word[2], desc_word[1], desc_word[0]}),
      .queue_level     (queue_level),
      .busy            (desc_busy),
      .reg_load_valid  (reg_load_valid),
      .reg_load_slot   (reg_load_slot),
      .reg_load_src    (reg_load_src),
      .reg_load_bytes  (reg_load_bytes),
      .dma_load_done   (dma_load_done),
      .dma_load_status (dma_load_status),
      .dma_slot_valid  (dma_slot_valid),
      .sched_slot_busy (sched_slot_busy),
      .reg_bind_valid  (reg_bind_valid),
      .reg_bind_model  (reg_bind_model),
      .reg_bind_slot   (reg_bind_slot),
      .reg_bind_chan   (reg_bind_chan),
      .reg_bind_at_hop (reg_bind_at_hop),
      .sched_pending   (sched_pending),
      .reg_thresh_valid(reg_thresh_valid),
      .reg_thresh_model(reg_thresh_model),
      .reg_thresh_class(reg_thresh_class),
      .reg_thresh_on   (reg_thresh_on),
      .reg_thresh_off  (reg_thresh_off),
      .reg_thresh_refr (reg_thresh_refr),
      .det_busy        (det_busy),
      .done_valid      (done_valid),
      .done_status     (done_status),
      .done_irq        (done_irq)
  );

endmodule
