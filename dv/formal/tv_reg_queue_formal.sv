// Formal harness for the tv_reg descriptor queue and dispatcher
module tv_reg_queue_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         push_valid,
    input logic [127:0] push_data,
    input logic         dma_load_done,
    input logic [  3:0] dma_load_status,
    input logic [  2:0] dma_slot_valid,
    input logic [  2:0] sched_slot_busy,
    input logic [  1:0] sched_pending,
    input logic         det_busy,
    input logic         track_pick
);

  `include "tv_defs.vh"
  `include "tv_reg_defs.vh"

  logic push_ready;
  logic [3:0] queue_level;
  logic busy;
  logic reg_load_valid;
  logic [TV_SLOT_W-1:0] reg_load_slot;
  logic [TV_AXI_ADDR_W-1:0] reg_load_src;
  logic [TV_BYTES_W-1:0] reg_load_bytes;
  logic reg_bind_valid;
  logic reg_bind_model;
  logic [TV_SLOT_W-1:0] reg_bind_slot;
  logic reg_bind_chan;
  logic [TV_HOP_W-1:0] reg_bind_at_hop;
  logic reg_thresh_valid;
  logic reg_thresh_model;
  logic [TV_CLASS_W-1:0] reg_thresh_class;
  logic [TV_SCORE_W-1:0] reg_thresh_on;
  logic [TV_SCORE_W-1:0] reg_thresh_off;
  logic [TV_REFR_W-1:0] reg_thresh_refr;
  logic done_valid;
  logic [3:0] done_status;
  logic done_irq;

  tv_reg_dispatch dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_data       (push_data),
      .queue_level     (queue_level),
      .busy            (busy),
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

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // tv_dma reports completion only for a load it was given
  logic load_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_open <= 1'b0;
    else if (reg_load_valid) load_open <= 1'b1;
    else if (dma_load_done) load_open <= 1'b0;
  end
  always @(*) if (!load_open) assume (!dma_load_done);

  wire [2:0] state = dut.state;
  wire start = (state == TV_DSP_IDLE) && (queue_level != 4'd0);
  wire running = (state != TV_DSP_IDLE) && (state != TV_DSP_SETTLE);
  wire pop = (state == TV_DSP_DONE);
  wire accept = push_valid && push_ready;

  // Shadow occupancy
  logic [3:0] count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= 4'd0;
    else count <= count + accept - pop;
  end

  // Tracked descriptor
  logic tracking;
  logic track_head;
  logic [127:0] track_data;
  logic [3:0] track_ahead;

  tv_formal_track #(
      .DATA_W (128),
      .AHEAD_W(4)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (track_pick),
      .push     (accept),
      .push_data(push_data),
      .pop      (pop),
      .count    (count),
      .tracking (tracking),
      .head     (track_head),
      .data     (track_data),
      .ahead    (track_ahead)
  );

  wire [2:0] track_index = dut.u_queue.rd_ptr[2:0] + track_ahead[2:0];

  // Cycles of the running descriptor not spent waiting for tv_dma or tv_det
  logic [3:0] own_cycles;
  wire unit_wait = ((state == TV_DSP_LOAD_WAIT) && !dma_load_done) ||
      ((state == TV_DSP_THRESH) && det_busy);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_cycles <= 4'd0;
    else if (state == TV_DSP_IDLE) own_cycles <= 4'd0;
    else if (running && !unit_wait) own_cycles <= own_cycles + 1'b1;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Level and full flag exact, a push into a full queue is refused
      assert (queue_level == count);
      assert (count <= TV_DESC_DEPTH);
      assert (push_ready == (count != TV_DESC_DEPTH));

      // The running descriptor stays at the head until its pop
      assert (!running || count != 4'd0);

      // Descriptors leave in push order
      assert (!tracking || track_ahead < count);
      assert (!(track_head && start) || dut.head == track_data);
      assert (!(track_head && running) || (dut.op == track_data[TV_DF_OP_LSB+:4] &&
          reg_load_src == track_data[TV_DF_LOAD_SRC_LSB+:TV_AXI_ADDR_W] &&
          reg_load_bytes == track_data[TV_DF_LOAD_BYTES_LSB+:TV_BYTES_W] &&
          reg_load_slot == track_data[TV_DF_LOAD_SLOT_LSB+:TV_SLOT_W] &&
          reg_bind_slot == track_data[TV_DF_BIND_SLOT_LSB+:TV_SLOT_W]));
      assert (!tracking || dut.u_queue.mem[track_index] == track_data);

      // A descriptor takes at most four cycles of its own besides waiting
      // for tv_dma or tv_det
      assert (own_cycles <= 4'd4);
      assert (!(state == TV_DSP_CHECK) || own_cycles == 4'd0);
      assert (!(state == TV_DSP_THRESH) || own_cycles == 4'd1);
      assert (!(state == TV_DSP_LOAD_WAIT) || own_cycles == 4'd2);
    end
  end

  // The head is taken in the cycle after the dispatcher is idle
  logic start_past;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_past <= 1'b0;
    else start_past <= start;
  end
  always @(posedge clk) begin
    if (started && rst_n && start_past) assert (state == TV_DSP_CHECK);
  end

endmodule
