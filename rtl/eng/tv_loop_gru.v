// GRU and INT8 dense pass sequencing of tv_loop.
// A GRU step is five passes. tv_loop makes the state pass itself, one +1
// term on the previous output slot, and asks tv_wdec for the four gate passes
// R, Z, NH and NX, each with its own block offset, element counts and dead
// masks. On the term side the pass number is the count of end tokens seen in
// the layer, and it selects the element reads and the tag's tile field.
module tv_loop_gru (
    sched_lcfg_in_ch,
    sched_lcfg_out_ch,
    new_span,
    new_nx_span,
    pass_cfg,
    pass_count,
    mask_dead,
    mask_dead_h,
    pass_gru,
    loop_pass_w8,
    loop_pass_in_ch,
    loop_pass_h_ch,
    loop_pass_w_offset,
    loop_pass_dead,
    loop_pass_dead_h,
    head_cfg,
    tile,
    wdec_term_h,
    wdec_term_ic,
    head_gru,
    gru_state,
    gru_last,
    gru_mode,
    gru_word,
    gru_dead
);

  `include "tv_defs.vh"
  `include "tv_loop_defs.vh"

  input wire [TV_CH_W-1:0] sched_lcfg_in_ch;
  input wire [TV_CH_W-1:0] sched_lcfg_out_ch;
  output wire [TV_LOOP_SPAN_W-1:0] new_span;
  output wire [TV_LOOP_NX_SPAN_W-1:0] new_nx_span;
  input wire [TV_LC_W-1:0] pass_cfg;
  input wire [TV_TILE_W-1:0] pass_count;
  input wire [TV_LOOP_DEAD_W-1:0] mask_dead;
  input wire [TV_GRU_H_MAX-1:0] mask_dead_h;
  output wire pass_gru;
  output wire loop_pass_w8;
  output wire [TV_CH_W-1:0] loop_pass_in_ch;
  output wire [TV_GRU_H_W-1:0] loop_pass_h_ch;
  output wire [TV_BYTES_W-1:0] loop_pass_w_offset;
  output wire [TV_LOOP_DEAD_W-1:0] loop_pass_dead;
  output wire [TV_GRU_H_MAX-1:0] loop_pass_dead_h;
  input wire [TV_LC_W-1:0] head_cfg;
  input wire [TV_TILE_W-1:0] tile;
  input wire wdec_term_h;
  input wire [TV_CH_IDX_W-1:0] wdec_term_ic;
  output wire head_gru;
  output wire gru_state;
  output wire gru_last;
  output wire [TV_LOOP_MODE_W-1:0] gru_mode;
  output wire [TV_ACT_ADDR_W-1:0] gru_word;
  output wire gru_dead;

  // Block spans of an incoming layer. A block is 64 bytes when H is above
  // 32 and 32 bytes otherwise.
  wire new_wide = sched_lcfg_out_ch > TV_DENSE8_HALF_OUTPUTS[TV_CH_W-1:0];
  wire [TV_CH_W:0] new_elements = {1'b0, sched_lcfg_in_ch} + {1'b0, sched_lcfg_out_ch};
  wire [TV_CH_W+1:0] new_nx_elements = {new_elements, 1'b0} + {2'b00, sched_lcfg_out_ch};
  wire [TV_LOOP_NX_SPAN_W-1:0] new_span_wide = {
    {(TV_LOOP_NX_SPAN_W - TV_CH_W - 1) {1'b0}}, new_elements
  } << (new_wide ? 6 : 5);

  assign new_span = new_span_wide[TV_LOOP_SPAN_W-1:0];
  assign new_nx_span = {{(TV_LOOP_NX_SPAN_W - TV_CH_W - 2) {1'b0}}, new_nx_elements} << (new_wide ? 6 : 5);
  wire unused_new_span = new_span_wide[TV_LOOP_NX_SPAN_W-1];

  // Pass requests. Gate pass k of a GRU is request k of its layer.
  wire [TV_KIND_W-1:0] pass_kind = pass_cfg[TV_LC_KIND+:TV_KIND_W];
  wire [TV_CH_W-1:0] pass_out_ch = pass_cfg[TV_LC_OUTCH+:TV_CH_W];
  wire [TV_LOOP_SPAN_W-1:0] pass_span = pass_cfg[TV_LC_GRUSPAN+:TV_LOOP_SPAN_W];
  wire [TV_LOOP_NX_SPAN_W-1:0] pass_nx_span = pass_cfg[TV_LC_NXSPAN+:TV_LOOP_NX_SPAN_W];
  wire [TV_GRU_PASS_W-1:0] pass_number = pass_count[TV_GRU_PASS_W-1:0] + 1'b1;
  wire unused_pass = ^{pass_count[TV_TILE_W-1:TV_GRU_PASS_W], pass_out_ch[TV_CH_W-1:TV_GRU_H_W]};

  assign pass_gru = pass_kind == TV_KIND_GRU;
  wire pass_nh = pass_gru && (pass_number == TV_GRU_PASS_NH);
  wire pass_nx = pass_gru && (pass_number == TV_GRU_PASS_NX);
  wire pass_reads_h = pass_gru && !pass_nx;

  reg [TV_BYTES_W-1:0] pass_skip;

  always @(*) begin
    case (pass_number)
      TV_GRU_PASS_Z: pass_skip = {1'b0, pass_span};
      TV_GRU_PASS_NH: pass_skip = {pass_span, 1'b0};
      TV_GRU_PASS_NX: pass_skip = pass_nx_span;
      default: pass_skip = {TV_BYTES_W{1'b0}};
    endcase
    if (!pass_gru) begin
      pass_skip = {TV_BYTES_W{1'b0}};
    end
  end

  assign loop_pass_w8 = pass_gru || ((pass_kind == TV_KIND_FC) && pass_cfg[TV_LC_W8]);
  assign loop_pass_in_ch = pass_nh ? {TV_CH_W{1'b0}} : pass_cfg[TV_LC_INCH+:TV_CH_W];
  assign loop_pass_h_ch = pass_reads_h ? pass_out_ch[TV_GRU_H_W-1:0] : {TV_GRU_H_W{1'b0}};
  assign loop_pass_w_offset = pass_cfg[TV_LC_WOFF+:TV_BYTES_W] + pass_skip;
  assign loop_pass_dead = pass_nh ? {TV_LOOP_DEAD_W{1'b0}} : mask_dead;
  assign loop_pass_dead_h = pass_reads_h ? mask_dead_h : {TV_GRU_H_MAX{1'b0}};

  // Term side. The state pass runs while no end token of the layer has
  // been taken, and the NX token ends the layer.
  wire [TV_ACT_ADDR_W-1:0] head_h_base = head_cfg[TV_LC_HBASE+:TV_ACT_ADDR_W];
  wire [TV_ACT_ADDR_W-1:0] head_in_base = head_cfg[TV_LC_INBASE+:TV_ACT_ADDR_W];
  wire head_h_live = head_cfg[TV_LC_HLIVE];
  wire reads_h = gru_state || wdec_term_h;
  wire [TV_ACT_ADDR_W-1:0] x_word = head_in_base + {
    {(TV_ACT_ADDR_W - TV_CH_IDX_W + TV_OFFSET_W) {1'b0}}, wdec_term_ic[TV_CH_IDX_W-1:TV_OFFSET_W]
  };
  wire unused_ic = ^wdec_term_ic[TV_OFFSET_W-1:0];

  assign head_gru = head_cfg[TV_LC_KIND+:TV_KIND_W] == TV_KIND_GRU;
  assign gru_state = head_gru && (tile == {{(TV_TILE_W - TV_GRU_PASS_W) {1'b0}}, TV_GRU_PASS_STATE});
  assign gru_last = tile == {{(TV_TILE_W - TV_GRU_PASS_W) {1'b0}}, TV_GRU_PASS_NX};
  assign gru_mode = gru_state ? TV_LOOP_MODE_SLOT : TV_LOOP_MODE_ELEMENT;
  assign gru_word = reads_h ? head_h_base : x_word;
  assign gru_dead = reads_h && !head_h_live;

endmodule
