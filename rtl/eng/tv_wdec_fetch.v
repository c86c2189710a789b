// Slot word fetch for the weight decoder.
// The first two words of a queued pass are fetched into a head buffer ahead
// of time, so a pass starts from flops while the main fetch catches up behind
// it. Main words go through a small prefetch FIFO tagged with a pass epoch,
// and words of a finished pass are dropped at the FIFO head. Neither fetch
// reads past the word that holds the stream's last byte, and that word is
// marked as last in the window.
module tv_wdec_fetch (
    clk,
    rst_n,
    head_start,
    head_word,
    head_count,
    head_span,
    head_ready,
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
  output wire head_ready;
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

  // Main stream state
  reg main_on;
  reg [TV_SLOT_ADDR_W-1:0] main_addr;
  reg [TV_WDEC_SPAN_W-1:0] main_index;
  reg [TV_WDEC_SPAN_W-1:0] main_last;
  reg [TV_WDEC_EPOCH_W-1:0] epoch;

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
  assign wdec_slot_addr = head_need ? head_addr + {{(TV_SLOT_ADDR_W - 2) {1'b0}}, head_issued} : main_addr;

  wire grant_head = dma_slot_gnt && head_need;
  wire grant_main = dma_slot_gnt && !head_need && main_need;
  wire main_final = main_index == main_last;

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
  wire return_main = dma_slot_rvalid && !flight2_head;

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

  // Main stream address, from the third word up to the stream's last
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_on    <= 1'b0;
      main_addr  <= {TV_SLOT_ADDR_W{1'b0}};
      main_index <= {TV_WDEC_SPAN_W{1'b0}};
      main_last  <= {TV_WDEC_SPAN_W{1'b0}};
      epoch      <= {TV_WDEC_EPOCH_W{1'b0}};
    end else begin
      if (restart) begin
        main_on    <= (head_total == 2'd2) && (|head_last[TV_WDEC_SPAN_W-1:1]);
        main_addr  <= head_addr + {{(TV_SLOT_ADDR_W - 2) {1'b0}}, 2'd2};
        main_index <= {{(TV_WDEC_SPAN_W - 2) {1'b0}}, 2'd2};
        main_last  <= head_last;
        epoch      <= epoch + 1'b1;
      end else begin
        if (main_stop || (grant_main && main_final)) begin
          main_on <= 1'b0;
        end
        if (grant_main) begin
          main_addr  <= main_addr + 1'b1;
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
