// Step queue between the digit stages and the drop stage.
// The decoder pushes at most one step per cycle and the drop stage takes up to
// two from the head, so the decoder can run ahead of a pass that waits for its
// late mask and the drop stage can catch up afterwards. The oldest entries sit
// in a window of flops and the rest in two RAM banks (even and odd entries),
// which refill the window two at a time. While the banks hold nothing, a new
// step is seen at the head in the cycle it arrives, so an empty queue adds no
// latency.
module tv_wdec_steps (
    clk,
    rst_n,
    push_valid,
    push_data,
    take,
    head0_valid,
    head0_data,
    head1_valid,
    head1_data,
    level
);

  `include "tv_wdec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [TV_WDEC_S_W-1:0] push_data;
  input wire [1:0] take;
  output wire head0_valid;
  output wire [TV_WDEC_S_W-1:0] head0_data;
  output wire head1_valid;
  output wire [TV_WDEC_S_W-1:0] head1_data;
  output wire [TV_WDEC_SQ_LEVEL_W-1:0] level;

  localparam integer BANK_ENTRIES_W = TV_WDEC_SQ_BANK_ADDR_W + 1;
  localparam integer COUNT_W = TV_WDEC_SQ_BANK_ADDR_W + 2;
  localparam integer WINDOW_READ = TV_WDEC_SQ_WINDOW - 2;

  // Window
  reg [TV_WDEC_S_W-1:0] window[0:TV_WDEC_SQ_WINDOW-1];
  reg [TV_WDEC_SQ_WINDOW_W-1:0] window_head;
  reg [TV_WDEC_SQ_WINDOW_W:0] window_count;
  wire [TV_WDEC_SQ_WINDOW_W-1:0] window_head1 = window_head + 1'b1;
  wire [TV_WDEC_SQ_WINDOW_W-1:0] window_tail = window_head + window_count[TV_WDEC_SQ_WINDOW_W-1:0];
  wire [TV_WDEC_SQ_WINDOW_W-1:0] window_tail1 = window_tail + 1'b1;

  // Banks and the read in flight
  reg [BANK_ENTRIES_W-1:0] bank_wr;
  reg [BANK_ENTRIES_W-1:0] bank_rd;
  reg [COUNT_W-1:0] bank_count;
  reg [1:0] arrive_count;
  reg arrive_odd_first;

  // A new step may go past the banks only while they hold and return nothing
  wire direct = (bank_count == {COUNT_W{1'b0}}) && (arrive_count == 2'd0);
  wire direct_valid = push_valid && direct;

  assign head0_valid = (window_count != {(TV_WDEC_SQ_WINDOW_W + 1) {1'b0}}) || direct_valid;
  assign head0_data = (window_count != {(TV_WDEC_SQ_WINDOW_W + 1) {1'b0}}) ? window[window_head] : push_data;
  assign head1_valid = (window_count > {{TV_WDEC_SQ_WINDOW_W{1'b0}}, 1'b1}) ||
      ((window_count == {{TV_WDEC_SQ_WINDOW_W{1'b0}}, 1'b1}) && direct_valid);
  assign head1_data = (window_count > {{TV_WDEC_SQ_WINDOW_W{1'b0}}, 1'b1}) ? window[window_head1] : push_data;

  // The drop stage takes the new step itself when it takes past the window
  wire push_taken = direct_valid && ({{(TV_WDEC_SQ_WINDOW_W - 1) {1'b0}}, take} > window_count);
  wire [1:0] window_taken = take - {1'b0, push_taken};
  wire push_to_window = direct_valid && !push_taken && (window_count != TV_WDEC_SQ_WINDOW[TV_WDEC_SQ_WINDOW_W:0]);
  wire push_to_bank = push_valid && !push_taken && !push_to_window;

  // Bank reads, two entries at a time while the window has room for them
  wire read_ok = (window_count + {{(TV_WDEC_SQ_WINDOW_W - 1) {1'b0}}, arrive_count}) <= WINDOW_READ[TV_WDEC_SQ_WINDOW_W:0];
  wire [1:0] read_count = !read_ok ? 2'd0 : (bank_count > {{(COUNT_W - 1) {1'b0}}, 1'b1}) ? 2'd2 :
      {1'b0, bank_count[0]};
  wire read_even = (read_count != 2'd0) && (!bank_rd[0] || (read_count == 2'd2));
  wire read_odd = (read_count != 2'd0) && (bank_rd[0] || (read_count == 2'd2));
  wire [TV_WDEC_SQ_BANK_ADDR_W-1:0] even_rd_addr = bank_rd[BANK_ENTRIES_W-1:1] +
      {{(TV_WDEC_SQ_BANK_ADDR_W - 1) {1'b0}}, bank_rd[0]};
  wire [TV_WDEC_SQ_BANK_ADDR_W-1:0] odd_rd_addr = bank_rd[BANK_ENTRIES_W-1:1];
  wire [TV_WDEC_S_W-1:0] even_rd_data;
  wire [TV_WDEC_S_W-1:0] odd_rd_data;

  tv_ram_1r1w #(
      .WIDTH (TV_WDEC_S_W),
      .DEPTH (TV_WDEC_SQ_BANK_DEPTH),
      .ADDR_W(TV_WDEC_SQ_BANK_ADDR_W)
  ) u_even (
      .clk    (clk),
      .rd_en  (read_even),
      .rd_addr(even_rd_addr),
      .rd_data(even_rd_data),
      .wr_en  (push_to_bank && !bank_wr[0]),
      .wr_addr(bank_wr[BANK_ENTRIES_W-1:1]),
      .wr_data(push_data)
  );

  tv_ram_1r1w #(
      .WIDTH (TV_WDEC_S_W),
      .DEPTH (TV_WDEC_SQ_BANK_DEPTH),
      .ADDR_W(TV_WDEC_SQ_BANK_ADDR_W)
  ) u_odd (
      .clk    (clk),
      .rd_en  (read_odd),
      .rd_addr(odd_rd_addr),
      .rd_data(odd_rd_data),
      .wr_en  (push_to_bank && bank_wr[0]),
      .wr_addr(bank_wr[BANK_ENTRIES_W-1:1]),
      .wr_data(push_data)
  );

  wire [TV_WDEC_S_W-1:0] arrive_first = arrive_odd_first ? odd_rd_data : even_rd_data;
  wire [TV_WDEC_S_W-1:0] arrive_second = arrive_odd_first ? even_rd_data : odd_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wr          <= {BANK_ENTRIES_W{1'b0}};
      bank_rd          <= {BANK_ENTRIES_W{1'b0}};
      bank_count       <= {COUNT_W{1'b0}};
      arrive_count     <= 2'd0;
      arrive_odd_first <= 1'b0;
    end else begin
      if (push_to_bank) begin
        bank_wr <= bank_wr + 1'b1;
      end
      bank_rd <= bank_rd + {{(BANK_ENTRIES_W - 2) {1'b0}}, read_count};
      bank_count <= bank_count + {{(COUNT_W - 1) {1'b0}}, push_to_bank} -
          {{(COUNT_W - 2) {1'b0}}, read_count};
      arrive_count <= read_count;
      arrive_odd_first <= bank_rd[0];
    end
  end

  // Window update. Arrivals and a direct step never meet, because a direct
  // step needs an empty read path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_head  <= {TV_WDEC_SQ_WINDOW_W{1'b0}};
      window_count <= {(TV_WDEC_SQ_WINDOW_W + 1) {1'b0}};
    end else begin
      window_head <= window_head + {{(TV_WDEC_SQ_WINDOW_W - 2) {1'b0}}, window_taken};
      window_count <= window_count - {{(TV_WDEC_SQ_WINDOW_W - 1) {1'b0}}, window_taken} +
          {{(TV_WDEC_SQ_WINDOW_W - 1) {1'b0}}, arrive_count} +
          {{TV_WDEC_SQ_WINDOW_W{1'b0}}, push_to_window};
    end
  end

  // Window data, without reset because the count says which slots hold steps
  always @(posedge clk) begin
    if (arrive_count != 2'd0) begin
      window[window_tail] <= arrive_first;
    end
    if (arrive_count == 2'd2) begin
      window[window_tail1] <= arrive_second;
    end
    if (push_to_window) begin
      window[window_tail] <= push_data;
    end
  end

  assign level = {{(TV_WDEC_SQ_LEVEL_W - TV_WDEC_SQ_WINDOW_W - 1) {1'b0}}, window_count} +
      {{(TV_WDEC_SQ_LEVEL_W - COUNT_W) {1'b0}}, bank_count} +
      {{(TV_WDEC_SQ_LEVEL_W - 2) {1'b0}}, arrive_count};

endmodule
