// AXI read address issue for one load.
// Bursts are at most 16 beats and end early at a 4 KB boundary. A burst
// counts as in flight from the cycle its address is presented until its last
// beat is taken, and a new address is presented only while fewer than four
// are in flight. Once stop is raised no new address is presented, but one
// already on the bus stays there until it is accepted.
module tv_dma_issue (
    clk,
    rst_n,
    start,
    start_addr,
    start_beats,
    stop,
    burst_done,
    idle,
    arvalid,
    arready,
    araddr,
    arlen
);

  `include "tv_defs.vh"
  `include "tv_dma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [31:0] start_addr;
  input wire [12:0] start_beats;
  input wire stop;
  input wire burst_done;
  output wire idle;
  output reg arvalid;
  input wire arready;
  output reg [31:0] araddr;
  output reg [7:0] arlen;

  reg [TV_AXI_ADDR_W-1:0] next_addr;
  reg [TV_BEATS_W-1:0] beats_left;
  reg [TV_BURSTS_W-1:0] in_flight;

  // Room before the next 4 KB boundary, capped at 16 beats
  wire near_boundary = (next_addr[11:7] == 5'h1F);
  wire [TV_BURST_W-1:0] room = near_boundary ? (5'd16 - {1'b0, next_addr[6:3]}) : 5'd16;
  wire [TV_BURST_W-1:0] burst_beats = (beats_left < {8'd0, room}) ? beats_left[4:0] : room;

  wire slot_free = (in_flight != TV_AXI_MAX_OUTSTANDING[TV_BURSTS_W-1:0]);
  wire                    present = !start && (beats_left != {TV_BEATS_W{1'b0}}) && !stop && slot_free &&
                                    (!arvalid || arready);

  assign idle = ((beats_left == {TV_BEATS_W{1'b0}}) || stop) && !arvalid &&
                (in_flight == {TV_BURSTS_W{1'b0}});

  // Address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      araddr <= {TV_AXI_ADDR_W{1'b0}};
      arlen <= 8'd0;
      next_addr <= {TV_AXI_ADDR_W{1'b0}};
      beats_left <= {TV_BEATS_W{1'b0}};
    end else begin
      if (start) begin
        next_addr  <= start_addr;
        beats_left <= start_beats;
      end else if (present) begin
        next_addr  <= next_addr + {24'd0, burst_beats, 3'b000};
        beats_left <= beats_left - {8'd0, burst_beats};
      end

      if (present) begin
        arvalid <= 1'b1;
        araddr  <= next_addr;
        arlen   <= {3'd0, burst_beats - 5'd1};
      end else if (arready) begin
        arvalid <= 1'b0;
      end
    end
  end

  // Bursts in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= {TV_BURSTS_W{1'b0}};
    end else if (present && !burst_done) begin
      in_flight <= in_flight + 1'b1;
    end else if (!present && burst_done) begin
      in_flight <= in_flight - 1'b1;
    end
  end

endmodule
