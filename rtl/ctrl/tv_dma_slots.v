// Weight slot RAMs and the engine read arbiter.
// The three engine readers share one read per cycle from the slot that
// sched_slot_sel picks, with fixed priority wdec, post, sched. The grant is
// combinational on the requests, the RAM is read in the grant cycle and the
// word is registered once more, so rvalid follows the grant by two cycles.
// A slot takes its load writes on its own port, and a read of the slot
// being written in that cycle is held off.
module tv_dma_slots (
    clk,
    rst_n,
    wr_en,
    wr_slot,
    wr_addr,
    wr_data,
    sched_slot_sel,
    rd_req,
    rd_addr,
    dma_rd_gnt,
    dma_rd_rvalid,
    dma_rd_rdata
);

  `include "tv_defs.vh"

  input wire clk;
  input wire rst_n;

  // Load writes
  input wire wr_en;
  input wire [1:0] wr_slot;
  input wire [9:0] wr_addr;
  input wire [255:0] wr_data;

  // Engine reads
  input wire [TV_SLOT_W-1:0] sched_slot_sel;
  input wire [2:0] rd_req;
  input wire [29:0] rd_addr;
  output wire [TV_SLOT_READERS-1:0] dma_rd_gnt;
  output reg [TV_SLOT_READERS-1:0] dma_rd_rvalid;
  output reg [TV_SLOT_WORD_W-1:0] dma_rd_rdata;

  // Arbiter
  wire blocked = wr_en && (wr_slot == sched_slot_sel);
  wire take_wdec = rd_req[TV_SLOT_RD_WDEC] && !blocked;
  wire take_post = rd_req[TV_SLOT_RD_POST] && !rd_req[TV_SLOT_RD_WDEC] && !blocked;
  wire take_sched = rd_req[TV_SLOT_RD_SCHED] && !rd_req[TV_SLOT_RD_WDEC] &&
                    !rd_req[TV_SLOT_RD_POST] && !blocked;

  assign dma_rd_gnt[TV_SLOT_RD_SCHED] = take_sched;
  assign dma_rd_gnt[TV_SLOT_RD_WDEC]  = take_wdec;
  assign dma_rd_gnt[TV_SLOT_RD_POST]  = take_post;

  wire read = take_wdec || take_post || take_sched;
  wire [TV_SLOT_ADDR_W-1:0] read_addr =
      take_wdec ? rd_addr[TV_SLOT_RD_WDEC*TV_SLOT_ADDR_W+:TV_SLOT_ADDR_W] :
      take_post ? rd_addr[TV_SLOT_RD_POST*TV_SLOT_ADDR_W+:TV_SLOT_ADDR_W] :
                  rd_addr[TV_SLOT_RD_SCHED*TV_SLOT_ADDR_W+:TV_SLOT_ADDR_W];

  // Slot RAMs
  wire [TV_SLOT_WORD_W-1:0] slot_rdata[0:TV_SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < TV_SLOTS; s = s + 1) begin : g_slot
      wire write_here = wr_en && (wr_slot == s);
      wire read_here = read && (sched_slot_sel == s);

      tv_ram_sp #(
          .WIDTH (TV_SLOT_WORD_W),
          .DEPTH (TV_SLOT_DEPTH),
          .ADDR_W(TV_SLOT_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? wr_addr : read_addr),
          .wdata(wr_data),
          .rdata(slot_rdata[s])
      );
    end
  endgenerate

  // Read return
  reg [TV_SLOT_READERS-1:0] granted_s1;
  reg [      TV_SLOT_W-1:0] slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_s1 <= {TV_SLOT_READERS{1'b0}};
      slot_s1 <= TV_SLOT_NONE;
      dma_rd_rvalid <= {TV_SLOT_READERS{1'b0}};
    end else begin
      granted_s1 <= dma_rd_gnt;
      slot_s1 <= sched_slot_sel;
      dma_rd_rvalid <= granted_s1;
    end
  end

  always @(posedge clk) begin
    if (granted_s1 != {TV_SLOT_READERS{1'b0}}) begin
      case (slot_s1)
        2'd0: dma_rd_rdata <= slot_rdata[0];
        2'd1: dma_rd_rdata <= slot_rdata[1];
        2'd2: dma_rd_rdata <= slot_rdata[2];
        default: dma_rd_rdata <= {TV_SLOT_WORD_W{1'b0}};
      endcase
    end
  end

endmodule
