// Bindings of the two model positions. A bind from tv_reg waits as the pending
// bind of its model until a hop start at or after its hop. While no hop runs
// we read the header of each pending image once, so that its footprint is at
// hand, and the due binds then resolve at the hop start itself: model 0's
// against model 1's binding, then model 1's against that result. We also keep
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
    fetch_ok,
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
  input wire fetch_ok;
  input wire hop_start;
  input wire [TV_HOP_W-1:0] mel_frame_hop;
  input wire overrun;
  input wire stream_error;
  input wire error_model;

  // Header reads of pending images
  output reg busy;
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

  reg [TV_MODELS-1:0] bound_stream;
  reg [TV_SLOT_W-1:0] bound_slot[0:TV_MODELS-1];
  reg [TV_FOOT_W-1:0] bound_foot0[0:TV_MODELS-1];
  reg [TV_FOOT_W-1:0] bound_foot1[0:TV_MODELS-1];
  reg [TV_MODELS-1:0] pend;
  reg [TV_MODELS-1:0] pend_chan;
  reg [TV_SLOT_W-1:0] pend_slot[0:TV_MODELS-1];
  reg [TV_HOP_W-1:0] pend_hop[0:TV_MODELS-1];
  reg [TV_MODELS-1:0] pend_known;
  reg [TV_MODELS-1:0] pend_stream;
  reg [TV_FOOT_W-1:0] pend_foot0[0:TV_MODELS-1];
  reg [TV_FOOT_W-1:0] pend_foot1[0:TV_MODELS-1];
  reg [TV_MODELS-1:0] restart_next;
  reg fetch_model;
  reg fetch_stale;
  reg [TV_MODELS-1:0] due;
  reg [TV_MODELS-1:0] unbind;
  reg [TV_MODELS-1:0] dropped;
  reg [TV_MODELS-1:0] want_header;

  assign pending = pend;
  assign model_slot = {bound_slot[1], bound_slot[0]};
  assign read_req = busy;

  // Due binds at this frame
  // A bind is due only once its header is known. One that arrives a few
  // cycles before a frame, or during a hop, therefore waits for the next one.
  always @(*) begin
    for (i = 0; i < TV_MODELS; i = i + 1) begin
      unbind[i] = pend_slot[i] == TV_SLOT_NONE;
      dropped[i] = !unbind[i] && !dma_slot_valid[pend_slot[i]];
      due[i] = hop_start && pend[i] && (mel_frame_hop >= pend_hop[i]) &&
          !(reg_bind_valid && (reg_bind_model == i[0])) &&
          (unbind[i] || dropped[i] || pend_known[i]);
      want_header[i] = pend[i] && !pend_known[i] && !unbind[i] && !dropped[i];
    end
  end

  // Pending binds and their headers
  wire fetch_start = !busy && fetch_ok && !hop_start && |want_header;
  wire fetch_pick = !want_header[0];
  wire fetch_done = busy && word_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= {TV_MODELS{1'b0}};
      pend_chan <= {TV_MODELS{1'b0}};
      pend_known <= {TV_MODELS{1'b0}};
      pend_stream <= {TV_MODELS{1'b0}};
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        pend_slot[m]  <= TV_SLOT_NONE;
        pend_hop[m]   <= {TV_HOP_W{1'b0}};
        pend_foot0[m] <= {TV_FOOT_W{1'b0}};
        pend_foot1[m] <= {TV_FOOT_W{1'b0}};
      end
      busy <= 1'b0;
      fetch_model <= 1'b0;
      fetch_stale <= 1'b0;
      read_slot <= {TV_SLOT_W{1'b0}};
    end else begin
      if (fetch_start) begin
        busy <= 1'b1;
        fetch_model <= fetch_pick;
        fetch_stale <= 1'b0;
        read_slot <= pend_slot[fetch_pick];
      end else if (fetch_done) begin
        busy <= 1'b0;
      end

      // A bind that replaces the one being read makes the read stale
      if (busy && reg_bind_valid && (reg_bind_model == fetch_model)) begin
        fetch_stale <= 1'b1;
      end

      for (m = 0; m < TV_MODELS; m = m + 1) begin
        if (reg_bind_valid && (reg_bind_model == m[0])) begin
          pend[m] <= 1'b1;
          pend_known[m] <= 1'b0;
          pend_chan[m] <= reg_bind_chan;
          pend_slot[m] <= reg_bind_slot;
          pend_hop[m] <= reg_bind_at_hop;
        end else if (due[m]) begin
          pend[m] <= 1'b0;
          pend_known[m] <= 1'b0;
        end else if (fetch_done && !fetch_stale && (fetch_model == m[0])) begin
          pend_known[m]  <= 1'b1;
          pend_stream[m] <= word[TV_IMG_STREAM];
          pend_foot0[m]  <= word[TV_IMG_FOOT0_LSB+:TV_FOOT_W];
          pend_foot1[m]  <= word[TV_IMG_FOOT1_LSB+:TV_FOOT_W];
        end
      end
    end
  end

  // Model 0 against model 1's binding
  wire take0 = due[0] && !unbind[0] && !dropped[0];
  wire keep1_stream = bound[1] && bound_stream[1];
  wire [TV_FOOT_W-1:0] keep1_foot0 = bound[1] ? bound_foot0[1] : {TV_FOOT_W{1'b0}};
  wire [TV_FOOT_W-1:0] keep1_foot1 = bound[1] ? bound_foot1[1] : {TV_FOOT_W{1'b0}};
  wire [TV_FOOT_W:0] sum0_foot0 = {1'b0, pend_foot0[0]} + {1'b0, keep1_foot0};
  wire [TV_FOOT_W:0] sum0_foot1 = {1'b0, pend_foot1[0]} + {1'b0, keep1_foot1};
  wire fits0 = !(pend_stream[0] || keep1_stream) ||
      ((sum0_foot0 <= TV_SCHED_FOOT_MAX) && (sum0_foot1 <= TV_SCHED_FOOT_MAX));
  wire apply0 = take0 && fits0;

  // Model 0 as it leaves this hop start
  wire now0_bound = apply0 || (bound[0] && !(due[0] && unbind[0]));
  wire now0_stream = apply0 ? pend_stream[0] : bound_stream[0];
  wire [TV_FOOT_W-1:0] now0_foot0 = apply0 ? pend_foot0[0] : bound_foot0[0];
  wire [TV_FOOT_W-1:0] now0_foot1 = apply0 ? pend_foot1[0] : bound_foot1[0];

  // Model 1 against that result
  wire take1 = due[1] && !unbind[1] && !dropped[1];
  wire keep0_stream = now0_bound && now0_stream;
  wire [TV_FOOT_W-1:0] keep0_foot0 = now0_bound ? now0_foot0 : {TV_FOOT_W{1'b0}};
  wire [TV_FOOT_W-1:0] keep0_foot1 = now0_bound ? now0_foot1 : {TV_FOOT_W{1'b0}};
  wire [TV_FOOT_W:0] sum1_foot0 = {1'b0, pend_foot0[1]} + {1'b0, keep0_foot0};
  wire [TV_FOOT_W:0] sum1_foot1 = {1'b0, pend_foot1[1]} + {1'b0, keep0_foot1};
  wire fits1 = !(pend_stream[1] || keep0_stream) ||
      ((sum1_foot0 <= TV_SCHED_FOOT_MAX) && (sum1_foot1 <= TV_SCHED_FOOT_MAX));
  wire apply1 = take1 && fits1;

  wire [TV_MODELS-1:0] apply = {apply1, apply0};
  wire [TV_MODELS-1:0] refuse = {take1 && !fits1, take0 && !fits0};
  wire [TV_MODELS-1:0] unbind_now = due & unbind;

  // Bindings change at the hop start only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= {TV_MODELS{1'b0}};
      bound_chan <= {TV_MODELS{1'b0}};
      bound_stream <= {TV_MODELS{1'b0}};
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        bound_slot[m]  <= TV_SLOT_NONE;
        bound_foot0[m] <= {TV_FOOT_W{1'b0}};
        bound_foot1[m] <= {TV_FOOT_W{1'b0}};
      end
      restart_next <= {TV_MODELS{1'b0}};
      err_bind <= 1'b0;
      det_clear <= {TV_MODELS{1'b0}};
      stream_restart <= {TV_MODELS{1'b0}};
    end else begin
      err_bind <= hop_start && (|(due & dropped) || |refuse);
      det_clear <= hop_start ? (apply | (restart_next & ~unbind_now)) : {TV_MODELS{1'b0}};
      stream_restart <= hop_start ? (apply | unbind_now | restart_next) : {TV_MODELS{1'b0}};

      // Restarts owed from this hop: a skipped frame leaves a gap in every
      // bound stream, and a failed stream starts again
      for (m = 0; m < TV_MODELS; m = m + 1) begin
        if (hop_start) begin
          restart_next[m] <= 1'b0;
        end else if (bound[m] && bound_stream[m] &&
                     (overrun || (stream_error && (error_model == m[0])))) begin
          restart_next[m] <= 1'b1;
        end

        if (apply[m]) begin
          bound[m] <= 1'b1;
          bound_slot[m] <= pend_slot[m];
          bound_chan[m] <= pend_chan[m];
          bound_stream[m] <= pend_stream[m];
          bound_foot0[m] <= pend_foot0[m];
          bound_foot1[m] <= pend_foot1[m];
        end else if (unbind_now[m]) begin
          bound[m] <= 1'b0;
          bound_stream[m] <= 1'b0;
          bound_slot[m] <= TV_SLOT_NONE;
          bound_foot0[m] <= {TV_FOOT_W{1'b0}};
          bound_foot1[m] <= {TV_FOOT_W{1'b0}};
        end
      end
    end
  end

  // Slots that a load must not touch
  genvar s;
  generate
    for (s = 0; s < TV_SLOTS; s = s + 1) begin : g_slot_busy
      assign slot_busy[s] = (bound[0] && (bound_slot[0] == s)) ||
          (bound[1] && (bound_slot[1] == s)) || (pend[0] && (pend_slot[0] == s)) ||
          (pend[1] && (pend_slot[1] == s)) || (busy && (read_slot == s));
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
