// Slot word fetch for the weight decoder.
// The first two words of a queued pass are fetched into a head buffer ahead
// of time, so a pass starts from flops while the main fetch catches up behind
// it. Main words go through a small prefetch FIFO tagged with a pass epoch,
// and words of a finished pass are dropped at the FIFO head. Neither fetch
// reads past the word that holds the stream's last byte, and that word is
// marked as last in the window. A dense pass fetches only the words of its
// live input elements, so both fetches walk its mask instead of counting.
module tv_wdec_fetch (
    clk,
    rst_n,
    head_start,
    head_word,
    head_count,
    head_span,
    head_dense,
    head_first,
    head_ready,
    next_live,
    next_first,
    next_last,
    next_in_ch,
    next_group_last,
    cur_live,
    cur_first,
    cur_last,
    cur_in_ch,
    cur_group_last,
    restart,
    main_stop,
    win_word0,
    win_word1,
    win_valid0,
    win_valid1,
    win_last0,
    win_last1,
    win_pop,
    wdec_slot_req,
    wdec_slot_addr,
    dma_slot_gnt,
    dma_slot_rvalid,
    dma_slot_rdata
);

  `include "tv_defs.vh"
  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire head_start;
  input wire [TV_SLOT_ADDR_W-1:0] head_word;
  input wire [1:0] head_count;
  input wire [TV_WDEC_SPAN_W-1:0] head_span;
  input wire head_dense;
  input wire [TV_CH_IDX_W-1:0] head_first;
  output wire head_ready;
  input wire [TV_CH_MAX-1:0] next_live;
  input wire [TV_CH_IDX_W-1:0] next_first;
  input wire [TV_CH_IDX_W-1:0] next_last;
  input wire [TV_CH_W-1:0] next_in_ch;
  input wire [TV_WDEC_GROUP_W-1:0] next_group_last;
  input wire [TV_CH_MAX-1:0] cur_live;
  input wire [TV_CH_IDX_W-1:0] cur_first;
  input wire [TV_CH_IDX_W-1:0] cur_last;
  input wire [TV_CH_W-1:0] cur_in_ch;
  input wire [TV_WDEC_GROUP_W-1:0] cur_group_last;
  input wire restart;
  input wire main_stop;
  output reg [TV_SLOT_WORD_W-1:0] win_word0;
  output reg [TV_SLOT_WORD_W-1:0] win_word1;
  output reg win_valid0;
  output reg win_valid1;
  output reg win_last0;
  output reg win_last1;
  input wire win_pop;
  output wire wdec_slot_req;
  output wire [TV_SLOT_ADDR_W-1:0] wdec_slot_addr;
  input wire dma_slot_gnt;
  input wire dma_slot_rvalid;
  input wire [TV_SLOT_WORD_W-1:0] dma_slot_rdata;

  localparam integer FIFO_W = TV_SLOT_WORD_W + TV_WDEC_EPOCH_W + 1;

  // Head buffer state
  reg head_busy;
  reg [TV_SLOT_ADDR_W-1:0] head_addr;
  reg [1:0] head_total;
  reg [TV_WDEC_SPAN_W-1:0] head_last;
  reg [1:0] head_issued;
  reg [1:0] head_got;
  reg [TV_SLOT_WORD_W-1:0] head_data0;
  reg [TV_SLOT_WORD_W-1:0] head_data1;

  // Dense walk of the queued pass
  reg head_walk;
  reg head_over;
  reg [TV_CH_IDX_W-1:0] head_elem;
  reg [TV_WDEC_GROUP_W-1:0] head_group;
  reg [TV_SLOT_ADDR_W-1:0] head_group_addr;
  reg [TV_SLOT_ADDR_W-1:0] head_walk_addr;

  // Main stream state
  reg main_on;
  reg [TV_SLOT_ADDR_W-1:0] main_addr;
  reg [TV_WDEC_SPAN_W-1:0] main_index;
  reg [TV_WDEC_SPAN_W-1:0] main_last;
  reg [TV_WDEC_EPOCH_W-1:0] epoch;
  reg main_walk;
  reg [TV_CH_IDX_W-1:0] main_elem;
  reg [TV_WDEC_GROUP_W-1:0] main_group;
  reg [TV_SLOT_ADDR_W-1:0] main_group_addr;

  // Requests in flight, two cycles to data
  reg flight1_valid;
  reg flight1_head;
  reg flight1_index;
  reg flight1_last;
  reg [TV_WDEC_EPOCH_W-1:0] flight1_epoch;
  reg flight2_valid;
  reg flight2_head;
  reg flight2_index;
  reg flight2_last;
  reg [TV_WDEC_EPOCH_W-1:0] flight2_epoch;

  wire unused_push_ready;
  wire fifo_pop_valid;
  wire fifo_pop_ready;
  wire [FIFO_W-1:0] fifo_pop_data;
  wire [TV_WDEC_WFIFO_ADDR_W:0] fifo_level;

  // Request select, head words first
  wire head_need = head_busy && (head_issued != head_total);
  wire [2:0] main_flight = {2'b00, flight1_valid & ~flight1_head} + {2'b00, flight2_valid & ~flight2_head};
  wire [TV_WDEC_WFIFO_ADDR_W+1:0] main_queued = {1'b0, fifo_level} + {{(TV_WDEC_WFIFO_ADDR_W - 1) {1'b0}}, main_flight};
  wire main_room = main_queued < TV_WDEC_WFIFO_DEPTH[TV_WDEC_WFIFO_ADDR_W+1:0];
  wire main_need = main_on && main_room;

  assign wdec_slot_req = head_need | main_need;
  assign wdec_slot_addr = !head_need ? main_addr : head_walk ? head_walk_addr :
      head_addr + {{(TV_SLOT_ADDR_W - 2) {1'b0}}, head_issued};

  wire grant_head = dma_slot_gnt && head_need;
  wire grant_main = dma_slot_gnt && !head_need && main_need;

  // Next live element words
  wire head_walk_last;
  wire [TV_CH_IDX_W-1:0] head_next_elem;
  wire [TV_WDEC_GROUP_W-1:0] head_next_group;
  wire [TV_SLOT_ADDR_W-1:0] head_next_group_addr;
  wire [TV_SLOT_ADDR_W-1:0] head_next_addr;

  tv_wdec_walk u_head_walk (
      .live           (next_live),
      .first          (next_first),
      .last           (next_last),
      .in_ch          (next_in_ch),
      .group_last     (next_group_last),
      .elem           (head_elem),
      .group          (head_group),
      .group_addr     (head_group_addr),
      .pass_last      (head_walk_last),
      .next_elem      (head_next_elem),
      .next_group     (head_next_group),
      .next_group_addr(head_next_group_addr),
      .next_addr      (head_next_addr)
  );

  wire main_walk_last;
  wire [TV_CH_IDX_W-1:0] main_next_elem;
  wire [TV_WDEC_GROUP_W-1:0] main_next_group;
  wire [TV_SLOT_ADDR_W-1:0] main_next_group_addr;
  wire [TV_SLOT_ADDR_W-1:0] main_next_addr;

  tv_wdec_walk u_main_walk (
      .live           (cur_live),
      .first          (cur_first),
      .last           (cur_last),
      .in_ch          (cur_in_ch),
      .group_last     (cur_group_last),
      .elem           (main_elem),
      .group          (main_group),
      .group_addr     (main_group_addr),
      .pass_last      (main_walk_last),
      .next_elem      (main_next_elem),
      .next_group     (main_next_group),
      .next_group_addr(main_next_group_addr),
      .next_addr      (main_next_addr)
  );

  wire main_final = main_walk ? main_walk_last : main_index == main_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight1_valid <= 1'b0;
      flight1_head  <= 1'b0;
      flight1_index <= 1'b0;
      flight1_last  <= 1'b0;
      flight1_epoch <= {TV_WDEC_EPOCH_W{1'b0}};
      flight2_valid <= 1'b0;
      flight2_head  <= 1'b0;
      flight2_index <= 1'b0;
      flight2_last  <= 1'b0;
      flight2_epoch <= {TV_WDEC_EPOCH_W{1'b0}};
    end else begin
      flight1_valid <= grant_head | grant_main;
      flight1_head  <= grant_head;
      flight1_index <= head_issued[0];
      flight1_last  <= main_final;
      flight1_epoch <= epoch;
      flight2_valid <= flight1_valid;
      flight2_head  <= flight1_head;
      flight2_index <= flight1_index;
      flight2_last  <= flight1_last;
      flight2_epoch <= flight1_epoch;
    end
  end

  wire return_head = dma_slot_rvalid && flight2_head;
  // Words of the INT8 path share the port, so only our own grants return here
  wire return_main = dma_slot_rvalid && flight2_valid && !flight2_head;

  // Head buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_busy   <= 1'b0;
      head_addr   <= {TV_SLOT_ADDR_W{1'b0}};
      head_total  <= 2'd0;
      head_last   <= {TV_WDEC_SPAN_W{1'b0}};
      head_issued <= 2'd0;
      head_got    <= 2'd0;
    end else begin
      if (head_start) begin
        head_busy   <= 1'b1;
        head_addr   <= head_word;
        head_total  <= head_count;
        head_last   <= head_span;
        head_issued <= 2'd0;
        head_got    <= 2'd0;
      end else if (restart) begin
        head_busy <= 1'b0;
        head_got  <= 2'd0;
      end else begin
        if (grant_head) begin
          head_issued <= head_issued + 2'd1;
        end
        // A dense pass with a single word to fetch learns it at its first grant
        if (grant_head && head_walk && head_walk_last && (head_issued == 2'd0)) begin
          head_total <= 2'd1;
        end
        if (return_head) begin
          head_got <= head_got + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (return_head && !flight2_index) begin
      head_data0 <= dma_slot_rdata;
    end
    if (return_head && flight2_index) begin
      head_data1 <= dma_slot_rdata;
    end
  end

  assign head_ready = head_busy && (head_got == head_total);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_walk       <= 1'b0;
      head_over       <= 1'b0;
      head_elem       <= {TV_CH_IDX_W{1'b0}};
      head_group      <= {TV_WDEC_GROUP_W{1'b0}};
      head_group_addr <= {TV_SLOT_ADDR_W{1'b0}};
      head_walk_addr  <= {TV_SLOT_ADDR_W{1'b0}};
    end else if (head_start) begin
      head_walk       <= head_dense;
      head_over       <= 1'b0;
      head_elem       <= head_first;
      head_group      <= {TV_WDEC_GROUP_W{1'b0}};
      head_group_addr <= head_word;
      head_walk_addr  <= head_word + {{(TV_SLOT_ADDR_W - TV_CH_IDX_W) {1'b0}}, head_first};
    end else if (grant_head && head_walk) begin
      head_over       <= head_walk_last;
      head_elem       <= head_next_elem;
      head_group      <= head_next_group;
      head_group_addr <= head_next_group_addr;
      head_walk_addr  <= head_next_addr;
    end
  end

  // Main stream address, from the third word up to the stream's last. A
  // dense pass takes over the walk where the head fetch left it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_on         <= 1'b0;
      main_addr       <= {TV_SLOT_ADDR_W{1'b0}};
      main_index      <= {TV_WDEC_SPAN_W{1'b0}};
      main_last       <= {TV_WDEC_SPAN_W{1'b0}};
      epoch           <= {TV_WDEC_EPOCH_W{1'b0}};
      main_walk       <= 1'b0;
      main_elem       <= {TV_CH_IDX_W{1'b0}};
      main_group      <= {TV_WDEC_GROUP_W{1'b0}};
      main_group_addr <= {TV_SLOT_ADDR_W{1'b0}};
    end else begin
      if (restart) begin
        if (head_walk) begin
          main_on   <= (head_total == 2'd2) && !head_over;
          main_addr <= head_walk_addr;
        end else begin
          main_on   <= (head_total == 2'd2) && (|head_last[TV_WDEC_SPAN_W-1:1]);
          main_addr <= head_addr + {{(TV_SLOT_ADDR_W - 2) {1'b0}}, 2'd2};
        end
        main_index      <= {{(TV_WDEC_SPAN_W - 2) {1'b0}}, 2'd2};
        main_last       <= head_last;
        epoch           <= epoch + 1'b1;
        main_walk       <= head_walk;
        main_elem       <= head_elem;
        main_group      <= head_group;
        main_group_addr <= head_group_addr;
      end else begin
        if (main_stop || (grant_main && main_final)) begin
          main_on <= 1'b0;
        end
        if (grant_main && main_walk) begin
          main_addr       <= main_next_addr;
          main_elem       <= main_next_elem;
          main_group      <= main_next_group;
          main_group_addr <= main_next_group_addr;
        end else if (grant_main) begin
          main_addr <= main_addr + 1'b1;
        end
        if (grant_main) begin
          main_index <= main_index + 1'b1;
        end
      end
    end
  end

  // Prefetch FIFO
  tv_fifo #(
      .WIDTH (FIFO_W),
      .DEPTH (TV_WDEC_WFIFO_DEPTH),
      .ADDR_W(TV_WDEC_WFIFO_ADDR_W)
  ) u_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(return_main),
      .push_ready(unused_push_ready),
      .push_data ({flight2_epoch, flight2_last, dma_slot_rdata}),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_data),
      .level     (fifo_level)
  );

  wire fifo_current = fifo_pop_data[FIFO_W-1-:TV_WDEC_EPOCH_W] == epoch;
  wire fifo_drop = fifo_pop_valid && !fifo_current;
  wire fifo_word_valid = fifo_pop_valid && fifo_current && !restart;
  wire fifo_last = fifo_pop_data[TV_SLOT_WORD_W];
  wire [TV_SLOT_WORD_W-1:0] fifo_word = fifo_pop_data[TV_SLOT_WORD_W-1:0];

  // Window of two words in front of the decoder
  reg fifo_take;

  always @(*) begin
    fifo_take = 1'b0;
    if (fifo_word_valid) begin
      if (win_pop) begin
        fifo_take = 1'b1;
      end else begin
        fifo_take = !win_valid0 || !win_valid1;
      end
    end
  end

  assign fifo_pop_ready = fifo_take | fifo_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid0 <= 1'b0;
      win_valid1 <= 1'b0;
      win_last0  <= 1'b0;
      win_last1  <= 1'b0;
    end else if (restart) begin
      win_valid0 <= head_total != 2'd0;
      win_valid1 <= head_total == 2'd2;
      win_last0  <= head_total == 2'd1;
      win_last1  <= (head_total == 2'd2) && !(|head_last[TV_WDEC_SPAN_W-1:1]);
    end else if (win_pop) begin
      if (win_valid1) begin
        win_valid1 <= fifo_take;
        win_last0  <= win_last1;
        win_last1  <= fifo_take && fifo_last;
      end else begin
        win_valid0 <= fifo_take;
        win_last0  <= fifo_take && fifo_last;
      end
    end else if (fifo_take) begin
      if (win_valid0) begin
        win_valid1 <= 1'b1;
        win_last1  <= fifo_last;
      end else begin
        win_valid0 <= 1'b1;
        win_last0  <= fifo_last;
      end
    end
  end

  always @(posedge clk) begin
    if (restart) begin
      win_word0 <= head_data0;
      win_word1 <= head_data1;
    end else if (win_pop) begin
      if (win_valid1) begin
        win_word0 <= win_word1;
        if (fifo_take) begin
          win_word1 <= fifo_word;
        end
      end else if (fifo_take) begin
        win_word0 <= fifo_word;
      end
    end else if (fifo_take) begin
      if (win_valid0) begin
        win_word1 <= fifo_word;
      end else begin
        win_word0 <= fifo_word;
      end
    end
  end

endmodule
