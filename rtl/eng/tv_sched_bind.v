// Bindings of the two model positions. A bind from tv_reg waits as the pending
// bind of its model until a hop start at or after its hop. The due binds are
// then applied in a short phase before the first model, model 0 first: an
// unbind at once, a bind after reading the new image's header and checking
// that its footprint fits beside the other position's binding. We also keep
// the restarts that a stream owes from an error or an overrun in the last hop.
module tv_sched_bind (
    clk,
    rst_n,
    reg_bind_valid,
    reg_bind_model,
    reg_bind_slot,
    reg_bind_chan,
    reg_bind_at_hop,
    dma_slot_valid,
    hop_start,
    mel_frame_hop,
    overrun,
    stream_error,
    error_model,
    busy,
    read_req,
    read_slot,
    word_valid,
    word,
    bound,
    bound_chan,
    model_slot,
    pending,
    slot_busy,
    err_bind,
    det_clear,
    stream_restart,
    region_model,
    region_base0,
    region_base1
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  input wire clk;
  input wire rst_n;

  // Binds from tv_reg
  input wire reg_bind_valid;
  input wire reg_bind_model;
  input wire [TV_SLOT_W-1:0] reg_bind_slot;
  input wire reg_bind_chan;
  input wire [TV_HOP_W-1:0] reg_bind_at_hop;
  input wire [TV_SLOTS-1:0] dma_slot_valid;

  // Hop events
  input wire hop_start;
  input wire [TV_HOP_W-1:0] mel_frame_hop;
  input wire overrun;
  input wire stream_error;
  input wire error_model;

  // Bind phase and its header reads
  output wire busy;
  output wire read_req;
  output reg [TV_SLOT_W-1:0] read_slot;
  input wire word_valid;
  input wire [TV_SLOT_WORD_W-1:0] word;

  // Bindings
  output reg [TV_MODELS-1:0] bound;
  output reg [TV_MODELS-1:0] bound_chan;
  output wire [TV_MODELS*TV_SLOT_W-1:0] model_slot;
  output wire [TV_MODELS-1:0] pending;
  output wire [TV_SLOTS-1:0] slot_busy;
  output reg err_bind;
  output reg [TV_MODELS-1:0] det_clear;
  output reg [TV_MODELS-1:0] stream_restart;

  // Region bases of one position
  input wire region_model;
  output reg [TV_ACT_ADDR_W-1:0] region_base0;
  output reg [TV_ACT_ADDR_W-1:0] region_base1;

  integer i;
  integer m;

  reg [TV_SCHED_BIND_ST_W-1:0] phase;
  reg [TV_MODELS-1:0] bound_stream;
  reg [TV_SLOT_W-1:0] bound_slot[0:TV_MODELS-1];
  reg [TV_FOOT_W-1:0] bound_foot0[0:TV_MODELS-1];
  reg [TV_FOOT_W-1:0] bound_foot1[0:TV_MODELS-1];
  reg [TV_MODELS-1:0] pend;
  reg [TV_MODELS-1:0] pend_chan;
  reg [TV_SLOT_W-1:0] pend_slot[0:TV_MODELS-1];
  reg [TV_HOP_W-1:0] pend_hop[0:TV_MODELS-1];
  reg [TV_SCHED_APPLY_W-1:0] apply_kind[0:TV_MODELS-1];
  reg [TV_SLOT_W-1:0] apply_slot[0:TV_MODELS-1];
  reg [TV_MODELS-1:0] apply_chan;
  reg bind_model;
  reg fit_stream;
  reg [TV_FOOT_W-1:0] fit_foot0;
  reg [TV_FOOT_W-1:0] fit_foot1;
  reg [TV_MODELS-1:0] restart_next;
  reg [TV_MODELS-1:0] due;
  reg [TV_MODELS-1:0] due_dropped;

  assign busy = (phase != TV_SCHED_BIND_IDLE);
  assign read_req = (phase == TV_SCHED_BIND_READ);
  assign pending = pend;
  assign model_slot = {bound_slot[1], bound_slot[0]};

  // Due binds at this frame
  always @(*) begin
    for (i = 0; i < TV_MODELS; i = i + 1) begin
      due[i] = hop_start && pend[i] && (mel_frame_hop >= pend_hop[i]) &&
          !(reg_bind_valid && (reg_bind_model == i[0]));
      due_dropped[i] = due[i] && (pend_slot[i] != TV_SLOT_NONE) && !dma_slot_valid[pend_slot[i]];
    end
  end

  // Pending binds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= {TV_MODELS{1'b0}};
      pend_chan <= {TV_MODELS{1'b0}};
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        pend_slot[m] <= TV_SLOT_NONE;
        pend_hop[m]  <= {TV_HOP_W{1'b0}};
      end
    end else begin
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        if (reg_bind_valid && (reg_bind_model == m[0])) begin
          pend[m] <= 1'b1;
          pend_chan[m] <= reg_bind_chan;
          pend_slot[m] <= reg_bind_slot;
          pend_hop[m] <= reg_bind_at_hop;
        end else if (due[m]) begin
          pend[m] <= 1'b0;
        end
      end
    end
  end

  // Footprint of the new image against the other position's binding
  wire other_model = !bind_model;
  wire other_stream = bound[other_model] && bound_stream[other_model];
  wire [TV_FOOT_W-1:0] other_foot0 = bound[other_model] ? bound_foot0[other_model] : 16'd0;
  wire [TV_FOOT_W-1:0] other_foot1 = bound[other_model] ? bound_foot1[other_model] : 16'd0;
  wire [TV_FOOT_W:0] pair_foot0 = {1'b0, fit_foot0} + {1'b0, other_foot0};
  wire [TV_FOOT_W:0] pair_foot1 = {1'b0, fit_foot1} + {1'b0, other_foot1};
  wire pair_fits = !(fit_stream || other_stream) ||
      ((pair_foot0 <= TV_SCHED_FOOT_MAX) && (pair_foot1 <= TV_SCHED_FOOT_MAX));
  wire last_model = bind_model;

  // Bind phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= TV_SCHED_BIND_IDLE;
      bound <= {TV_MODELS{1'b0}};
      bound_chan <= {TV_MODELS{1'b0}};
      bound_stream <= {TV_MODELS{1'b0}};
      apply_chan <= {TV_MODELS{1'b0}};
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        bound_slot[m]  <= TV_SLOT_NONE;
        bound_foot0[m] <= {TV_FOOT_W{1'b0}};
        bound_foot1[m] <= {TV_FOOT_W{1'b0}};
        apply_kind[m]  <= TV_SCHED_APPLY_NONE;
        apply_slot[m]  <= TV_SLOT_NONE;
      end
      bind_model <= 1'b0;
      read_slot <= {TV_SLOT_W{1'b0}};
      fit_stream <= 1'b0;
      fit_foot0 <= {TV_FOOT_W{1'b0}};
      fit_foot1 <= {TV_FOOT_W{1'b0}};
      restart_next <= {TV_MODELS{1'b0}};
      err_bind <= 1'b0;
      det_clear <= {TV_MODELS{1'b0}};
      stream_restart <= {TV_MODELS{1'b0}};
    end else begin
      err_bind <= 1'b0;
      det_clear <= {TV_MODELS{1'b0}};
      stream_restart <= {TV_MODELS{1'b0}};

      // Restarts owed from this hop: a skipped frame leaves a gap in every
      // bound stream, and a failed stream starts again
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        if (bound[m] && bound_stream[m] &&
            (overrun || (stream_error && (error_model == m[0])))) begin
          restart_next[m] <= 1'b1;
        end
      end

      case (phase)
        // Dropped binds are reported at once, the others wait for their turn
        TV_SCHED_BIND_IDLE: begin
          if (hop_start) begin
            phase <= TV_SCHED_BIND_SCAN;
            bind_model <= 1'b0;
            err_bind <= |due_dropped;
            for (m = 0; m < TV_MODELS; m = m + 1) begin
              if (due[m] && (pend_slot[m] == TV_SLOT_NONE)) begin
                apply_kind[m] <= TV_SCHED_APPLY_UNBIND;
              end else if (due[m] && !due_dropped[m]) begin
                apply_kind[m] <= TV_SCHED_APPLY_BIND;
              end
              apply_slot[m] <= pend_slot[m];
              apply_chan[m] <= pend_chan[m];
            end
            stream_restart <= restart_next;
            det_clear <= restart_next;
            restart_next <= {TV_MODELS{1'b0}};
          end
        end

        TV_SCHED_BIND_SCAN: begin
          if (apply_kind[bind_model] == TV_SCHED_APPLY_BIND) begin
            read_slot <= apply_slot[bind_model];
            phase <= TV_SCHED_BIND_READ;
          end else begin
            if (apply_kind[bind_model] == TV_SCHED_APPLY_UNBIND) begin
              bound[bind_model] <= 1'b0;
              bound_stream[bind_model] <= 1'b0;
              bound_slot[bind_model] <= TV_SLOT_NONE;
              stream_restart[bind_model] <= 1'b1;
            end
            apply_kind[bind_model] <= TV_SCHED_APPLY_NONE;
            bind_model <= 1'b1;
            if (last_model) begin
              phase <= TV_SCHED_BIND_IDLE;
            end
          end
        end

        TV_SCHED_BIND_READ: begin
          if (word_valid) begin
            fit_stream <= word[TV_IMG_STREAM];
            fit_foot0 <= word[TV_IMG_FOOT0_LSB+:TV_FOOT_W];
            fit_foot1 <= word[TV_IMG_FOOT1_LSB+:TV_FOOT_W];
            phase <= TV_SCHED_BIND_FIT;
          end
        end

        TV_SCHED_BIND_FIT: begin
          if (pair_fits) begin
            bound[bind_model] <= 1'b1;
            bound_slot[bind_model] <= apply_slot[bind_model];
            bound_chan[bind_model] <= apply_chan[bind_model];
            bound_stream[bind_model] <= fit_stream;
            bound_foot0[bind_model] <= fit_foot0;
            bound_foot1[bind_model] <= fit_foot1;
            stream_restart[bind_model] <= 1'b1;
            det_clear[bind_model] <= 1'b1;
          end else begin
            err_bind <= 1'b1;
          end
          apply_kind[bind_model] <= TV_SCHED_APPLY_NONE;
          bind_model <= 1'b1;
          phase <= last_model ? TV_SCHED_BIND_IDLE : TV_SCHED_BIND_SCAN;
        end

        default: phase <= TV_SCHED_BIND_IDLE;
      endcase
    end
  end

  // Slots that a load must not touch
  genvar s;
  generate
    for (s = 0; s < TV_SLOTS; s = s + 1) begin : g_slot_busy
      assign slot_busy[s] = (bound[0] && (bound_slot[0] == s)) ||
          (bound[1] && (bound_slot[1] == s)) || (pend[0] && (pend_slot[0] == s)) ||
          (pend[1] && (pend_slot[1] == s)) ||
          ((apply_kind[0] == TV_SCHED_APPLY_BIND) && (apply_slot[0] == s)) ||
          ((apply_kind[1] == TV_SCHED_APPLY_BIND) && (apply_slot[1] == s));
    end
  endgenerate

  // Region bases: streams grow up from word 0 at position 0 and down from the
  // last word at position 1, and full planes lie between them
  always @(*) begin
    if (bound_stream[region_model]) begin
      region_base0 = region_model ? TV_SCHED_CAPACITY[TV_ACT_ADDR_W-1:0] -
          bound_foot0[1][TV_ACT_ADDR_W-1:0] : {TV_ACT_ADDR_W{1'b0}};
      region_base1 = region_model ? TV_SCHED_CAPACITY[TV_ACT_ADDR_W-1:0] -
          bound_foot1[1][TV_ACT_ADDR_W-1:0] : {TV_ACT_ADDR_W{1'b0}};
    end else if (region_model && bound[0] && bound_stream[0]) begin
      region_base0 = bound_foot0[0][TV_ACT_ADDR_W-1:0];
      region_base1 = bound_foot1[0][TV_ACT_ADDR_W-1:0];
    end else begin
      region_base0 = {TV_ACT_ADDR_W{1'b0}};
      region_base1 = {TV_ACT_ADDR_W{1'b0}};
    end
  end

endmodule
