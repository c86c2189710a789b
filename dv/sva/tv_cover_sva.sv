// Cover points of the top-level tests

// Ports, resets, overruns and events, seen from tv_top
module tv_cover_top_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       psel,
    input logic       arvalid,
    input logic       arready,
    input logic       rvalid,
    input logic       rready,
    input logic       rlast,
    input logic [1:0] rresp,
    input logic       tvalid,
    input logic       sched_busy,
    input logic       sched_err_overrun,
    input logic       reg_evt_pop,
    input logic [4:0] det_evt_count,
    input logic       wdec_term_valid,
    input logic       loop_term_ready,
    input logic       wdec_term_eop,
    input logic       wdec_term_neg,
    input logic [1:0] wdec_term_shift,
    input logic       wdec_term_first,
    input logic [7:0] wdec_term_oc,
    input logic [7:0] wdec_term_ic,
    input logic [8:0] wdec_term_empty,
    input logic       wdec_term_dense,
    input logic       sched_lcfg_valid,
    input logic       loop_lcfg_ready,
    input logic       sched_lcfg_stream,
    input logic [3:0] sched_lcfg_kind,
    input logic [2:0] sched_lcfg_kw,
    input logic [8:0] sched_lcfg_in_ch,
    input logic [4:0] sched_lcfg_tap_live,
    input logic       reg_bind_valid,
    input logic       reg_bind_model,
    input logic [1:0] reg_bind_slot,
    input logic [2:0] dma_slot_valid,
    input logic [3:0] sched_model_slot,
    input logic       sched_err_bind,
    input logic       sched_det_start,
    input logic       sched_det_model,
    input logic       sched_det_warm
);

  // Bursts in flight
  int bursts;
  always_ff @(posedge clk) begin
    if (!rst_n) bursts <= 0;
    else bursts <= bursts + int'(arvalid && arready) - int'(rvalid && rready && rlast);
  end

  c_four_bursts :
  cover property (@(posedge clk) disable iff (!rst_n) bursts == 4);

  c_slverr_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == 2'b10);

  // Reset with a port busy, and an access in the first cycle after reset.
  // The flops here have no reset on purpose: at the first clock edge in
  // reset they still hold the last cycle before it.
  logic rst_q;
  logic psel_q;
  logic tvalid_q;
  logic engine_q;
  logic axi_q;
  logic reset_apb;
  logic reset_axi;
  logic reset_pcm;
  logic reset_engine;
  logic first_apb;
  logic first_pcm;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    psel_q <= psel;
    tvalid_q <= tvalid;
    engine_q <= sched_busy;
    axi_q <= bursts != 0 || arvalid;
    reset_apb <= !rst_n && rst_q && psel_q;
    reset_axi <= !rst_n && rst_q && axi_q;
    reset_pcm <= !rst_n && rst_q && tvalid_q;
    reset_engine <= !rst_n && rst_q && engine_q;
    first_apb <= rst_n && !rst_q && psel;
    first_pcm <= rst_n && !rst_q && tvalid;
  end

  c_reset_apb_busy :
  cover property (@(posedge clk) reset_apb);

  c_reset_axi_busy :
  cover property (@(posedge clk) reset_axi);

  c_reset_pcm_busy :
  cover property (@(posedge clk) reset_pcm);

  c_reset_engine_busy :
  cover property (@(posedge clk) reset_engine);

  c_apb_first_cycle :
  cover property (@(posedge clk) first_apb);

  c_pcm_first_cycle :
  cover property (@(posedge clk) first_pcm);

  // Control
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) sched_err_overrun);

  c_event_popped :
  cover property (@(posedge clk) disable iff (!rst_n) reg_evt_pop && det_evt_count != 0);

  // Terms from tv_wdec
  wire term = wdec_term_valid && loop_term_ready;
  logic pass_open;
  logic last_dense;
  logic [7:0] last_oc;
  logic [7:0] last_ic;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open  <= 1'b0;
      last_dense <= 1'b0;
    end else if (term) begin
      pass_open <= !wdec_term_eop;
      last_dense <= !wdec_term_eop && wdec_term_dense;
      last_oc <= wdec_term_oc;
      last_ic <= wdec_term_ic;
    end
  end

  c_lone_eop :
  cover property (@(posedge clk) disable iff (!rst_n) term && wdec_term_eop && !pass_open);

  c_first_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      term && !wdec_term_eop && wdec_term_first && wdec_term_empty != 9'd0);

  c_minus8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      term && !wdec_term_eop && !wdec_term_dense && wdec_term_neg && wdec_term_shift == 2'd3);

  // A dense weight that needs two digits sends two terms for one channel pair
  c_dense_two_digit :
  cover property (@(posedge clk) disable iff (!rst_n)
      term && !wdec_term_eop && wdec_term_dense && last_dense &&
      wdec_term_oc == last_oc && wdec_term_ic == last_ic);

  // Streaming layers as tv_loop takes them
  wire stream_take = sched_lcfg_valid && loop_lcfg_ready && sched_lcfg_stream;
  wire [4:0] kernel_taps = 5'((1 << sched_lcfg_kw) - 1);

  c_stream_dead_tap :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_take && sched_lcfg_kind <= 4'd3 && (sched_lcfg_tap_live & kernel_taps) != kernel_taps);

  c_stream_tpool_words :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_take && sched_lcfg_kind == 4'd6 && sched_lcfg_in_ch > 9'd64);

  // A bind to a valid slot that is dropped can only have failed the
  // footprint check
  logic [1:0] bind_slot[2];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_slot[0] <= 2'd3;
      bind_slot[1] <= 2'd3;
    end else if (reg_bind_valid) begin
      bind_slot[reg_bind_model] <= reg_bind_slot;
    end
  end

  logic bind_refused;
  always_comb begin
    bind_refused = 1'b0;
    for (int m = 0; m < 2; m++)
      bind_refused |= bind_slot[m] != 2'd3 && dma_slot_valid[bind_slot[m]] &&
          sched_model_slot[2*m+:2] != bind_slot[m];
  end

  c_bind_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sched_err_bind && bind_refused);

  // Warm-up hops and the first decision after them
  logic [1:0] warm;
  always_ff @(posedge clk) begin
    if (!rst_n) warm <= 2'b00;
    else if (sched_det_start) warm[sched_det_model] <= sched_det_warm;
  end

  c_stream_warm_hop :
  cover property (@(posedge clk) disable iff (!rst_n) sched_det_start && sched_det_warm);

  c_stream_warm_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_det_start && !sched_det_warm && warm[sched_det_model]);

endmodule

// Descriptor queue and loads rejected before any read
module tv_cover_reg_sva (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic is_push,
    input logic push_ready
);

  c_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite && is_push && !push_ready);

endmodule

module tv_cover_dispatch_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic [3:0] op,
    input logic       load_fields_bad,
    input logic [2:0] sched_slot_busy,
    input logic [1:0] reg_load_slot
);

  `include "tv_defs.vh"
  `include "tv_reg_defs.vh"

c_load_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == TV_DSP_CHECK && op == TV_OP_LOAD &&
      (load_fields_bad || sched_slot_busy[reg_load_slot]));

endmodule

// An escape whose zero run ends the tile pass
module tv_cover_decode_sva (
    input logic clk,
    input logic rst_n,
    input logic escape0,
    input logic pass_end,
    input logic oc_weight
);

  // The step registers of tv_wdec_decode load every cycle, so the escape
  // flag reaches the output channel stage three cycles after the parse
  logic [2:0] escape_stage;
  always_ff @(posedge clk) escape_stage <= {escape_stage[1:0], escape0};

  c_escape_pass_end :
  cover property (@(posedge clk) disable iff (!rst_n) pass_end && escape_stage[2] && !oc_weight);

endmodule

// Clamp modes of the requantizer
module tv_cover_requant_sva #(
    parameter integer LANES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               out_valid,
    input logic [        1:0] clamp_s4,
    input logic [        7:0] relu6_s4,
    input logic [LANES*8-1:0] out_bytes
);

  `include "tv_defs.vh"

  logic at_max;
  always_comb begin
    at_max = 1'b0;
    for (int lane = 0; lane < LANES; lane++) at_max |= out_bytes[lane*8+:8] == relu6_s4;
  end

  c_clamp_none :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && clamp_s4 == TV_CLAMP_NONE);

  c_clamp_relu :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && clamp_s4 == TV_CLAMP_RELU);

  c_clamp_relu6 :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && clamp_s4 == TV_CLAMP_RELU6);

  c_relu6_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && clamp_s4 == TV_CLAMP_RELU6 && at_max);

endmodule

bind tv_top tv_cover_top_sva u_cover_top_sva (.*);
bind tv_reg tv_cover_reg_sva u_cover_reg_sva (.*);
bind tv_reg_dispatch tv_cover_dispatch_sva u_cover_dispatch_sva (.*);
bind tv_wdec_decode tv_cover_decode_sva u_cover_decode_sva (.*);
// Every group of four lanes has its own copy of the stage-4 operands
bind tv_post_requant tv_cover_requant_sva #(
    .LANES(LANES)
) u_cover_requant_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .clamp_s4 (group_clamp_s4[1:0]),
    .relu6_s4 (group_relu6_s4[TV_ACT_W-1:0]),
    .out_bytes(out_bytes)
);
