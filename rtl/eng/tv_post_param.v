// Parameter record prefetch.
// The fetcher walks the slot words that hold a layer's records once per
// tile pass, running up to one layer ahead of the drain, and pushes them into
// a four-word FIFO. The extractor hands out one record per pop, in channel
// order, and starts every pass at the layer's first record. A GRU's four
// record blocks are one pass of 4 H records, and its gate jobs take up to
// four at a time from a window over the head word and the FIFO's next word.
module tv_post_param (
    clk,
    rst_n,
    cfg_valid,
    cfg0_record_base,
    cfg0_out_ch,
    cfg0_passes,
    cfg0_first_index_next,
    cfg1_record_base,
    cfg1_out_ch,
    cfg1_passes,
    cfg_retire,
    post_slot_req,
    post_slot_addr,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata,
    rec_valid,
    rec_bias,
    rec_mult,
    rec_shift,
    rec_bias_next,
    rec_pop,
    gate_count,
    gate_ready,
    gate_bias,
    gate_mult,
    gate_shift,
    gate_pop
);

  `include "tv_defs.vh"
  `include "tv_post_defs.vh"

  input wire clk;
  input wire rst_n;

  // Layer configs: index 0 is the layer being drained
  input wire [1:0] cfg_valid;
  input wire [11:0] cfg0_record_base;
  input wire [8:0] cfg0_out_ch;
  input wire [9:0] cfg0_passes;
  input wire [1:0] cfg0_first_index_next;
  input wire [11:0] cfg1_record_base;
  input wire [8:0] cfg1_out_ch;
  input wire [9:0] cfg1_passes;
  input wire cfg_retire;

  // Slot read port
  output wire post_slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] post_slot_addr;
  input wire dma_slot_gnt;
  input wire dma_slot_rvalid;
  input wire [255:0] dma_slot_rdata;

  // Records
  output wire rec_valid;
  output wire [23:0] rec_bias;
  output wire [31:0] rec_mult;
  output wire [5:0] rec_shift;
  output wire [23:0] rec_bias_next;
  input wire rec_pop;

  // Unit records of a gate job
  input wire [TV_POST_GATE_COUNT_W-1:0] gate_count;
  output wire gate_ready;
  output wire [TV_POST_GATE_UNITS*TV_BIAS_W-1:0] gate_bias;
  output wire [TV_POST_GATE_UNITS*TV_MULT_W-1:0] gate_mult;
  output wire [TV_POST_GATE_UNITS*TV_SHIFT_W-1:0] gate_shift;
  input wire gate_pop;

  localparam integer RECORD_INDEX_W = 12;
  localparam integer RECORD_USED_W = TV_PR_SHIFT_LSB + TV_SHIFT_W;

  // Fetch position
  reg [1:0] fetch_sel;
  reg fetch_busy;
  reg [TV_SLOT_ADDR_W-1:0] fetch_addr;
  reg [TV_SLOT_ADDR_W-1:0] fetch_first;
  reg [TV_SLOT_ADDR_W-1:0] fetch_last;
  reg [TV_TILE_W-1:0] fetch_passes_left;
  reg [TV_POST_PFIFO_ADDR_W:0] in_flight;

  wire [11:0] sel_record_base = fetch_sel[0] ? cfg1_record_base : cfg0_record_base;
  wire [8:0] sel_out_ch = fetch_sel[0] ? cfg1_out_ch : cfg0_out_ch;
  wire [9:0] sel_passes = fetch_sel[0] ? cfg1_passes : cfg0_passes;
  wire sel_valid = !fetch_sel[1] && cfg_valid[fetch_sel[0]];
  // Only the word part of the last record index matters to the fetch
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  RECORD_INDEX_W-1:0] sel_last_record = sel_record_base +
      {{(RECORD_INDEX_W - TV_CH_W) {1'b0}}, sel_out_ch} - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TV_POST_PFIFO_ADDR_W:0] fifo_level;
  wire [TV_POST_PFIFO_ADDR_W+1:0] fifo_claimed = {1'b0, fifo_level} + {1'b0, in_flight};
  wire fifo_room = (fifo_claimed < TV_POST_PFIFO_DEPTH[TV_POST_PFIFO_ADDR_W+1:0]);
  wire fetch_end = (fetch_addr == fetch_last) && (fetch_passes_left == 10'd1);
  wire grant = post_slot_req && dma_slot_gnt;

  assign post_slot_req  = fetch_busy && fifo_room;
  assign post_slot_addr = fetch_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_sel         <= 2'd0;
      fetch_busy        <= 1'b0;
      fetch_addr        <= {TV_SLOT_ADDR_W{1'b0}};
      fetch_first       <= {TV_SLOT_ADDR_W{1'b0}};
      fetch_last        <= {TV_SLOT_ADDR_W{1'b0}};
      fetch_passes_left <= {TV_TILE_W{1'b0}};
    end else begin
      fetch_sel <= fetch_sel + {1'b0, grant && fetch_end} - {1'b0, cfg_retire};

      if (!fetch_busy && sel_valid) begin
        fetch_busy        <= 1'b1;
        fetch_addr        <= sel_record_base[RECORD_INDEX_W-1:2];
        fetch_first       <= sel_record_base[RECORD_INDEX_W-1:2];
        fetch_last        <= sel_last_record[RECORD_INDEX_W-1:2];
        fetch_passes_left <= sel_passes;
      end else if (grant) begin
        if (fetch_addr != fetch_last) begin
          fetch_addr <= fetch_addr + 1'b1;
        end else if (fetch_end) begin
          fetch_busy <= 1'b0;
        end else begin
          fetch_addr        <= fetch_first;
          fetch_passes_left <= fetch_passes_left - 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= {(TV_POST_PFIFO_ADDR_W + 1) {1'b0}};
    end else begin
      in_flight <= in_flight + {{TV_POST_PFIFO_ADDR_W{1'b0}}, grant} -
          {{TV_POST_PFIFO_ADDR_W{1'b0}}, dma_slot_rvalid};
    end
  end

  // Word FIFO and head word
  // The head word has its own register in front of the FIFO, so the bias
  // that the extractor hands out in the next cycle is known one cycle early.
  // A word that returns while the head is free goes straight into it, which
  // keeps the timing of a show-ahead FIFO. The request rule counts the head word as a FIFO entry,
  // so a returning word is always accepted and push_ready goes unused.
  reg word_valid;
  reg [TV_SLOT_WORD_W-1:0] word;
  wire word_pop;
  wire queue_valid;
  wire [TV_SLOT_WORD_W-1:0] queue_word;
  wire [TV_POST_PFIFO_ADDR_W:0] queue_level;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire head_take = !word_valid || word_pop;
  wire head_bypass = head_take && !queue_valid;
  wire [TV_SLOT_WORD_W-1:0] word_next = !head_take ? word :
      (queue_valid ? queue_word : dma_slot_rdata);

  assign fifo_level = queue_level + {{TV_POST_PFIFO_ADDR_W{1'b0}}, word_valid};

  tv_fifo #(
      .WIDTH (TV_SLOT_WORD_W),
      .DEPTH (TV_POST_PFIFO_DEPTH),
      .ADDR_W(TV_POST_PFIFO_ADDR_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dma_slot_rvalid && !head_bypass),
      .push_ready(fifo_push_ready),
      .push_data (dma_slot_rdata),
      .pop_valid (queue_valid),
      .pop_ready (head_take),
      .pop_data  (queue_word),
      .level     (queue_level)
  );

  // A gate job that ends the layer's records inside the FIFO's next word
  // drops that word too, because the next layer fetches its own words.
  wire word_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else if (head_take) begin
      word_valid <= (queue_valid || dma_slot_rvalid) && !word_drop;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      word <= word_next;
    end
  end

  // Record extractor
  reg                      pass_fresh;
  reg  [              1:0] record_index;
  reg  [              8:0] records_left;

  wire [              1:0] index_now = pass_fresh ? cfg0_record_base[1:0] : record_index;
  wire [              8:0] left_now = pass_fresh ? cfg0_out_ch : records_left;
  wire [RECORD_USED_W-1:0] record = word[index_now*TV_POST_RECORD_W+:RECORD_USED_W];
  wire                     pass_end = (left_now == 9'd1);

  assign rec_valid = word_valid && cfg_valid[0];
  assign rec_bias  = record[TV_PR_BIAS_LSB+:TV_BIAS_W];
  assign rec_mult  = record[TV_PR_MULT_LSB+:TV_MULT_W];
  assign rec_shift = record[TV_PR_SHIFT_LSB+:TV_SHIFT_W];
  // Gate window
  wire [2*TV_SLOT_WORD_W-1:0] window = {queue_word, word};
  wire [3:0] gate_reach = {2'b00, index_now} + {1'b0, gate_count};
  wire gate_spans = (gate_reach > 4'd4);
  wire gate_end = (left_now == {{(9 - TV_POST_GATE_COUNT_W) {1'b0}}, gate_count});

  assign gate_ready = word_valid && cfg_valid[0] && (!gate_spans || queue_valid);
  assign word_drop  = gate_pop && gate_spans && gate_end;

  genvar unit;
  generate
    for (unit = 0; unit < TV_POST_GATE_UNITS; unit = unit + 1) begin : g_unit
      wire [2:0] position = {1'b0, index_now} + unit;
      wire [RECORD_USED_W-1:0] unit_record = window[position*TV_POST_RECORD_W+:RECORD_USED_W];

      assign gate_bias[unit*TV_BIAS_W+:TV_BIAS_W] = unit_record[TV_PR_BIAS_LSB+:TV_BIAS_W];
      assign gate_mult[unit*TV_MULT_W+:TV_MULT_W] = unit_record[TV_PR_MULT_LSB+:TV_MULT_W];
      assign gate_shift[unit*TV_SHIFT_W+:TV_SHIFT_W] = unit_record[TV_PR_SHIFT_LSB+:TV_SHIFT_W];
    end
  endgenerate

  assign word_pop = (rec_pop && (pass_end || (index_now == 2'd3))) ||
      (gate_pop && (gate_end || (gate_reach >= 4'd4)));

  // Bias of the next cycle
  wire pass_fresh_next = rec_pop ? pass_end : (gate_pop ? gate_end : pass_fresh);
  wire [1:0] record_index_next = rec_pop ? index_now + 1'b1 :
      (gate_pop ? gate_reach[1:0] : record_index);
  wire [1:0] index_next = pass_fresh_next ? cfg0_first_index_next : record_index_next;

  assign rec_bias_next = word_next[index_next*TV_POST_RECORD_W+TV_PR_BIAS_LSB+:TV_BIAS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_fresh   <= 1'b1;
      record_index <= 2'd0;
      records_left <= 9'd0;
    end else begin
      pass_fresh   <= pass_fresh_next;
      record_index <= record_index_next;
      if (rec_pop) begin
        records_left <= left_now - 1'b1;
      end else if (gate_pop) begin
        records_left <= left_now - {{(9 - TV_POST_GATE_COUNT_W) {1'b0}}, gate_count};
      end
    end
  end

endmodule
