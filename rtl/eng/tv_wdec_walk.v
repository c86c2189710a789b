// Next slot word of a dense pass that skips dead input elements.
// A dense pass visits, group by group, the live elements of its mask in
// rising order, or element 0 alone when none is live. Given the element we
// stand on, this finds the one after it with a priority encoder over the live
// elements above it, and its slot address.
module tv_wdec_walk (
    live,
    first,
    last,
    in_ch,
    group_last,
    elem,
    group,
    group_addr,
    pass_last,
    next_elem,
    next_group,
    next_group_addr,
    next_addr
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire [TV_CH_MAX-1:0] live;
  input wire [TV_CH_IDX_W-1:0] first;
  input wire [TV_CH_IDX_W-1:0] last;
  input wire [TV_CH_W-1:0] in_ch;
  input wire [TV_WDEC_GROUP_W-1:0] group_last;
  input wire [TV_CH_IDX_W-1:0] elem;
  input wire [TV_WDEC_GROUP_W-1:0] group;
  input wire [TV_SLOT_ADDR_W-1:0] group_addr;
  output wire pass_last;
  output wire [TV_CH_IDX_W-1:0] next_elem;
  output wire [TV_WDEC_GROUP_W-1:0] next_group;
  output wire [TV_SLOT_ADDR_W-1:0] next_group_addr;
  output wire [TV_SLOT_ADDR_W-1:0] next_addr;

  wire [TV_CH_MAX-1:0] above = live & (({TV_CH_MAX{1'b1}} << elem) << 1);
  wire unused_found;
  wire [TV_CH_IDX_W-1:0] step_elem;

  tv_wdec_find #(
      .INDEX_W(TV_CH_IDX_W)
  ) u_step (
      .bits (above),
      .found(unused_found),
      .index(step_elem)
  );

  wire group_end = elem == last;
  wire [TV_SLOT_ADDR_W-1:0] in_ch_words = {{(TV_SLOT_ADDR_W - TV_CH_W) {1'b0}}, in_ch};
  wire [TV_SLOT_ADDR_W-1:0] elem_words = {{(TV_SLOT_ADDR_W - TV_CH_IDX_W) {1'b0}}, step_elem};
  wire [TV_SLOT_ADDR_W-1:0] first_words = {{(TV_SLOT_ADDR_W - TV_CH_IDX_W) {1'b0}}, first};

  assign pass_last = group_end && (group == group_last);
  assign next_elem = group_end ? first : step_elem;
  assign next_group = group + {{(TV_WDEC_GROUP_W - 1) {1'b0}}, group_end};
  assign next_group_addr = group_end ? group_addr + in_ch_words : group_addr;
  assign next_addr = group_end ? group_addr + in_ch_words + first_words : group_addr + elem_words;

endmodule
