// Descriptor queue and dispatcher.
// Descriptors wait in an eight-entry queue and run one at a time, in order.
// The head stays in the queue while it runs and is popped when it completes,
// so QUEUE_LEVEL counts the running descriptor. Checks use fields latched
// from the head, and every request to tv_dma, tv_sched or tv_det is issued
// from its own state, so the request strobes are flop decodes.
module tv_reg_dispatch (
    clk,
    rst_n,
    push_valid,
    push_ready,
    push_data,
    queue_level,
    busy,
    reg_load_valid,
    reg_load_slot,
    reg_load_src,
    reg_load_bytes,
    dma_load_done,
    dma_load_status,
    dma_slot_valid,
    sched_slot_busy,
    reg_bind_valid,
    reg_bind_model,
    reg_bind_slot,
    reg_bind_chan,
    reg_bind_at_hop,
    sched_pending,
    reg_thresh_valid,
    reg_thresh_model,
    reg_thresh_class,
    reg_thresh_on,
    reg_thresh_off,
    reg_thresh_refr,
    det_busy,
    done_valid,
    done_status,
    done_irq
);

  `include "tv_defs.vh"
  `include "tv_reg_defs.vh"

  input wire clk;
  input wire rst_n;

  // Queue input
  input wire push_valid;
  output wire push_ready;
  input wire [127:0] push_data;
  output wire [3:0] queue_level;
  output wire busy;

  // Load
  output wire reg_load_valid;
  output reg [TV_SLOT_W-1:0] reg_load_slot;
  output reg [TV_AXI_ADDR_W-1:0] reg_load_src;
  output reg [TV_BYTES_W-1:0] reg_load_bytes;
  input wire dma_load_done;
  input wire [TV_ERR_W-1:0] dma_load_status;
  input wire [TV_SLOTS-1:0] dma_slot_valid;
  input wire [TV_SLOTS-1:0] sched_slot_busy;

  // Bind
  output wire reg_bind_valid;
  output reg reg_bind_model;
  output reg [TV_SLOT_W-1:0] reg_bind_slot;
  output reg reg_bind_chan;
  output reg [TV_HOP_W-1:0] reg_bind_at_hop;
  input wire [TV_MODELS-1:0] sched_pending;

  // Threshold
  output wire reg_thresh_valid;
  output reg reg_thresh_model;
  output reg [TV_CLASS_W-1:0] reg_thresh_class;
  output reg [TV_SCORE_W-1:0] reg_thresh_on;
  output reg [TV_SCORE_W-1:0] reg_thresh_off;
  output reg [TV_REFR_W-1:0] reg_thresh_refr;
  input wire det_busy;

  // Completion
  output reg done_valid;
  output reg [3:0] done_status;
  output reg done_irq;

  reg  [          2:0] state;
  reg  [          3:0] op;
  reg                  irq_req;
  reg                  bind_replace;
  reg  [ TV_ERR_W-1:0] status;

  wire                 head_valid;
  wire [TV_DESC_W-1:0] head;
  wire                 pop = (state == TV_DSP_DONE);

  // Queue
  tv_fifo #(
      .WIDTH (TV_DESC_W),
      .DEPTH (TV_DESC_DEPTH),
      .ADDR_W(TV_DESC_ADDR_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .level     (queue_level)
  );

  assign busy = (state != TV_DSP_IDLE);
  assign reg_load_valid = (state == TV_DSP_LOAD_REQ);
  assign reg_bind_valid = (state == TV_DSP_BIND_REQ);

  // The threshold write is not registered: it must land in the same cycle in
  // which det_busy was seen low, or a decision starting at that edge could
  // see the threshold change under it.
  assign reg_thresh_valid = (state == TV_DSP_THRESH) && !det_busy;

  // Field checks
  wire load_slot_bad = (reg_load_slot == TV_SLOT_NONE);
  wire load_src_bad = (reg_load_src[2:0] != 3'd0);
  wire load_bytes_bad = (reg_load_bytes[2:0] != 3'd0) ||
                        (reg_load_bytes < TV_LOAD_BYTES_MIN) ||
                        (reg_load_bytes > TV_LOAD_BYTES_MAX);
  wire load_fields_bad = load_slot_bad || load_src_bad || load_bytes_bad;
  wire thresh_fields_bad = (reg_thresh_off > reg_thresh_on);
  wire bind_slot_invalid = (reg_bind_slot != TV_SLOT_NONE) && !dma_slot_valid[reg_bind_slot];
  wire bind_pending = sched_pending[reg_bind_model] && !bind_replace;

  // Sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= TV_DSP_IDLE;
      status <= TV_ERR_NONE;
    end else begin
      case (state)
        TV_DSP_IDLE: begin
          if (head_valid) begin
            state <= TV_DSP_CHECK;
          end
        end

        TV_DSP_CHECK: begin
          status <= TV_ERR_NONE;
          state  <= TV_DSP_DONE;
          case (op)
            TV_OP_LOAD: begin
              if (load_fields_bad) begin
                status <= TV_ERR_DESC_BAD;
              end else if (sched_slot_busy[reg_load_slot]) begin
                status <= TV_ERR_LOAD_BUSY;
              end else begin
                state <= TV_DSP_LOAD_REQ;
              end
            end
            TV_OP_BIND: begin
              if (bind_slot_invalid) begin
                status <= TV_ERR_BIND_INVALID;
              end else if (bind_pending) begin
                status <= TV_ERR_BIND_PENDING;
              end else begin
                state <= TV_DSP_BIND_REQ;
              end
            end
            TV_OP_THRESH: begin
              if (thresh_fields_bad) begin
                status <= TV_ERR_DESC_BAD;
              end else begin
                state <= TV_DSP_THRESH;
              end
            end
            default: begin
              status <= TV_ERR_DESC_BAD;
            end
          endcase
        end

        TV_DSP_LOAD_REQ: begin
          state <= TV_DSP_LOAD_WAIT;
        end

        TV_DSP_LOAD_WAIT: begin
          if (dma_load_done) begin
            status <= dma_load_status;
            state  <= TV_DSP_DONE;
          end
        end

        TV_DSP_BIND_REQ: begin
          state <= TV_DSP_DONE;
        end

        TV_DSP_THRESH: begin
          if (!det_busy) begin
            state <= TV_DSP_DONE;
          end
        end

        TV_DSP_DONE: begin
          state <= TV_DSP_SETTLE;
        end

        // One spare cycle after every descriptor gives tv_sched time to show
        // an accepted bind in sched_pending and sched_slot_busy before the
        // next descriptor is checked.
        default: begin
          state <= TV_DSP_IDLE;
        end
      endcase
    end
  end

  // Head fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= 4'd0;
      irq_req <= 1'b0;
      bind_replace <= 1'b0;
      reg_load_slot <= {TV_SLOT_W{1'b0}};
      reg_load_src <= {TV_AXI_ADDR_W{1'b0}};
      reg_load_bytes <= {TV_BYTES_W{1'b0}};
      reg_bind_model <= 1'b0;
      reg_bind_slot <= {TV_SLOT_W{1'b0}};
      reg_bind_chan <= 1'b0;
      reg_bind_at_hop <= {TV_HOP_W{1'b0}};
      reg_thresh_model <= 1'b0;
      reg_thresh_class <= {TV_CLASS_W{1'b0}};
      reg_thresh_on <= {TV_SCORE_W{1'b0}};
      reg_thresh_off <= {TV_SCORE_W{1'b0}};
      reg_thresh_refr <= {TV_REFR_W{1'b0}};
    end else if (state == TV_DSP_IDLE && head_valid) begin
      op <= head[TV_DF_OP_LSB+:4];
      irq_req <= head[TV_DF_IRQ];
      bind_replace <= head[TV_DF_BIND_REPLACE];
      reg_load_slot <= head[TV_DF_LOAD_SLOT_LSB+:TV_SLOT_W];
      reg_load_src <= head[TV_DF_LOAD_SRC_LSB+:TV_AXI_ADDR_W];
      reg_load_bytes <= head[TV_DF_LOAD_BYTES_LSB+:TV_BYTES_W];
      reg_bind_model <= head[TV_DF_BIND_MODEL];
      reg_bind_slot <= head[TV_DF_BIND_SLOT_LSB+:TV_SLOT_W];
      reg_bind_chan <= head[TV_DF_BIND_CHAN];
      reg_bind_at_hop <= head[TV_DF_BIND_HOP_LSB+:TV_HOP_W];
      reg_thresh_model <= head[TV_DF_THR_MODEL];
      reg_thresh_class <= head[TV_DF_THR_CLASS_LSB+:TV_CLASS_W];
      reg_thresh_on <= head[TV_DF_THR_ON_LSB+:TV_SCORE_W];
      reg_thresh_off <= head[TV_DF_THR_OFF_LSB+:TV_SCORE_W];
      reg_thresh_refr <= head[TV_DF_THR_REFR_LSB+:TV_REFR_W];
    end
  end

  // Completion report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_status <= TV_ERR_NONE;
      done_irq <= 1'b0;
    end else begin
      done_valid <= pop;
      if (pop) begin
        done_status <= status;
        done_irq <= irq_req;
      end
    end
  end

endmodule
