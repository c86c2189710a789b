// Radix-2 delay-feedback butterfly of the FFT pipeline.
// In the first half of every 2*DEPTH block the input goes into the delay line
// and the line's old content (last block's differences) leaves. In the second
// half the input meets its partner from the line, the sum leaves and the
// difference goes back in. Output lags the input by DEPTH + 1 cycles.
module tv_fft_butterfly #(
    parameter integer WIDTH = 18,
    parameter integer DEPTH = 256,
    parameter integer LOG2_DEPTH = 8
) (
    clk,
    rst_n,
    run,
    position,
    in_re,
    in_im,
    out_re,
    out_im
);

  input wire clk;

  // Only the RAM form has a control flop to reset
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire run;
  input wire [LOG2_DEPTH:0] position;
  input wire [WIDTH-1:0] in_re;
  input wire [WIDTH-1:0] in_im;
  output reg [WIDTH:0] out_re;
  output reg [WIDTH:0] out_im;


  wire second = position[LOG2_DEPTH];
  wire [WIDTH:0] in_re_x = {in_re[WIDTH-1], in_re};
  wire [WIDTH:0] in_im_x = {in_im[WIDTH-1], in_im};
  wire [WIDTH:0] delayed_re;
  wire [WIDTH:0] delayed_im;

  // Sum out, difference back into the line
  wire [WIDTH:0] feed_re = second ? delayed_re - in_re_x : in_re_x;
  wire [WIDTH:0] feed_im = second ? delayed_im - in_im_x : in_im_x;

  always @(posedge clk) begin
    if (run) begin
      out_re <= second ? delayed_re + in_re_x : delayed_re;
      out_im <= second ? delayed_im + in_im_x : delayed_im;
    end
  end

  generate
    if (DEPTH >= 8) begin : g_ram
      // The line is a circular buffer. The write is registered and the read
      // is issued two samples ahead so that neither the RAM output nor the
      // RAM input sits in the same cycle as the adders.
      reg                   write_en;
      reg  [LOG2_DEPTH-1:0] write_addr;
      reg  [   2*WIDTH+1:0] write_data;
      reg  [   2*WIDTH+1:0] read_q;
      wire [   2*WIDTH+1:0] read_data;
      localparam [LOG2_DEPTH-1:0] LEAD = 2;
      wire [LOG2_DEPTH-1:0] read_addr = position[LOG2_DEPTH-1:0] + LEAD;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_en <= 1'b0;
        end else begin
          write_en <= run;
        end
      end

      always @(posedge clk) begin
        if (run) begin
          write_addr <= position[LOG2_DEPTH-1:0];
          write_data <= {feed_re, feed_im};
          read_q <= read_data;
        end
      end

      tv_ram_1r1w #(
          .WIDTH (2 * WIDTH + 2),
          .DEPTH (DEPTH),
          .ADDR_W(LOG2_DEPTH)
      ) u_line (
          .clk    (clk),
          .rd_en  (run),
          .rd_addr(read_addr),
          .rd_data(read_data),
          .wr_en  (write_en),
          .wr_addr(write_addr),
          .wr_data(write_data)
      );

      assign delayed_re = read_q[2*WIDTH+1:WIDTH+1];
      assign delayed_im = read_q[WIDTH:0];
    end else begin : g_flops
      reg [2*WIDTH+1:0] line[0:DEPTH-1];
      integer i;

      always @(posedge clk) begin
        if (run) begin
          line[0] <= {feed_re, feed_im};
          for (i = 1; i < DEPTH; i = i + 1) begin
            line[i] <= line[i-1];
          end
        end
      end

      assign delayed_re = line[DEPTH-1][2*WIDTH+1:WIDTH+1];
      assign delayed_im = line[DEPTH-1][WIDTH:0];
    end
  endgenerate

endmodule
