// Model image loader and weight slot owner.
// A load clears its slot's valid flag, reads the image over AXI with up to
// four bursts in flight and runs CRC-32 over each beat as it arrives. Beats
// are packed four to a 256-bit word and written into the load's own slot.
// The last beat is the trailer, and the slot turns valid only when every beat
// came back OKAY and the trailer matches the CRC.
module tv_dma (
    clk,
    rst_n,
    arvalid,
    arready,
    arid,
    araddr,
    arlen,
    arsize,
    arburst,
    arlock,
    arcache,
    arprot,
    rvalid,
    rready,
    rid,
    rdata,
    rresp,
    rlast,
    reg_load_valid,
    reg_load_slot,
    reg_load_src,
    reg_load_bytes,
    dma_load_done,
    dma_load_status,
    dma_slot_valid,
    sched_slot_sel,
    rd_req,
    rd_addr,
    dma_rd_gnt,
    dma_rd_rvalid,
    dma_rd_rdata
);

  `include "tv_defs.vh"
  `include "tv_dma_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 read manager
  output wire arvalid;
  input wire arready;
  output wire [3:0] arid;
  output wire [31:0] araddr;
  output wire [7:0] arlen;
  output wire [2:0] arsize;
  output wire [1:0] arburst;
  output wire arlock;
  output wire [3:0] arcache;
  output wire [2:0] arprot;
  input wire rvalid;
  output reg rready;
  input wire [3:0] rid;
  input wire [63:0] rdata;
  input wire [1:0] rresp;
  input wire rlast;

  // Load request
  input wire reg_load_valid;
  input wire [TV_SLOT_W-1:0] reg_load_slot;
  input wire [TV_AXI_ADDR_W-1:0] reg_load_src;
  input wire [TV_BYTES_W-1:0] reg_load_bytes;
  output reg dma_load_done;
  output reg [TV_ERR_W-1:0] dma_load_status;
  output reg [TV_SLOTS-1:0] dma_slot_valid;

  // Engine reads
  input wire [TV_SLOT_W-1:0] sched_slot_sel;
  input wire [2:0] rd_req;
  input wire [29:0] rd_addr;
  output wire [TV_SLOT_READERS-1:0] dma_rd_gnt;
  output wire [TV_SLOT_READERS-1:0] dma_rd_rvalid;
  output wire [TV_SLOT_WORD_W-1:0] dma_rd_rdata;

  // Fixed address channel fields
  assign arid = TV_AXI_ID;
  assign arsize = TV_AXI_SIZE_8B;
  assign arburst = TV_AXI_BURST_INCR;
  assign arlock = 1'b0;
  assign arcache = TV_AXI_CACHE;
  assign arprot = TV_AXI_PROT;

  // With one ID the data comes back in order, so RID is not needed. RRESP[0]
  // only tells SLVERR from DECERR, and both fail the load the same way.
  wire                  unused_inputs = ^{rid, rresp[0], reg_load_bytes[2:0]};

  reg                   state;
  reg  [ TV_SLOT_W-1:0] slot;
  reg  [TV_BEATS_W-1:0] last_beat;
  reg  [TV_BEATS_W-1:0] beat_count;
  reg                   bus_error;
  reg                   crc_match;
  reg  [          31:0] crc;

  wire                  issue_idle;
  reg                   beat_s1;
  reg  [          63:0] data_s1;
  reg                   error_s1;
  reg                   last_s1;
  reg  [           1:0] lane_s1;
  reg  [           9:0] word_s1;

  wire                  start = reg_load_valid && (state == TV_LOAD_IDLE);
  wire [TV_BEATS_W-1:0] start_beats = reg_load_bytes[TV_BYTES_W-1:TV_BEAT_BYTES_LOG2];
  wire                  beat = rvalid && rready && (state == TV_LOAD_RUN);

  // Stop in the cycle the error beat is taken, so no new address follows it
  wire                  stop_issue = bus_error || (beat_s1 && error_s1) || (beat && rresp[1]);

  tv_dma_issue u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_addr (reg_load_src),
      .start_beats(start_beats),
      .stop       (stop_issue),
      .burst_done (beat && rlast),
      .idle       (issue_idle),
      .arvalid    (arvalid),
      .arready    (arready),
      .araddr     (araddr),
      .arlen      (arlen)
  );

  // Ready from the first cycle out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready <= 1'b0;
    end else begin
      rready <= 1'b1;
    end
  end

  // Beat stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1 <= 1'b0;
      data_s1 <= 64'd0;
      error_s1 <= 1'b0;
      last_s1 <= 1'b0;
      lane_s1 <= 2'd0;
      word_s1 <= 10'd0;
      beat_count <= {TV_BEATS_W{1'b0}};
    end else begin
      beat_s1 <= beat;
      if (start) begin
        beat_count <= {TV_BEATS_W{1'b0}};
      end else if (beat) begin
        data_s1 <= rdata;
        error_s1 <= rresp[1];
        last_s1 <= (beat_count == last_beat);
        lane_s1 <= beat_count[1:0];
        word_s1 <= beat_count[11:2];
        beat_count <= beat_count + 1'b1;
      end
    end
  end

  // CRC and trailer check
  wire [31:0] crc_next;

  tv_dma_crc64 u_crc (
      .crc_in (crc),
      .data   (data_s1),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc <= TV_CRC_INIT;
      crc_match <= 1'b0;
      bus_error <= 1'b0;
    end else if (start) begin
      crc <= TV_CRC_INIT;
      crc_match <= 1'b0;
      bus_error <= 1'b0;
    end else if (beat_s1) begin
      if (error_s1) begin
        bus_error <= 1'b1;
      end
      if (last_s1) begin
        crc_match <= (~crc == data_s1[31:0]);
      end else begin
        crc <= crc_next;
      end
    end
  end

  // Word packing
  reg                      write_s2;
  reg [TV_SLOT_ADDR_W-1:0] word_s2;
  reg [TV_SLOT_WORD_W-1:0] packed_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s2 <= 1'b0;
      word_s2  <= {TV_SLOT_ADDR_W{1'b0}};
    end else begin
      write_s2 <= beat_s1 && (lane_s1 == 2'd3 || last_s1);
      if (beat_s1) begin
        word_s2 <= word_s1;
      end
    end
  end

  // Lanes past the last beat of a short final word are written as zero
  always @(posedge clk) begin
    if (beat_s1) begin
      case (lane_s1)
        2'd0: packed_word <= {192'd0, data_s1};
        2'd1: packed_word[127:64] <= data_s1;
        2'd2: packed_word[191:128] <= data_s1;
        default: packed_word[255:192] <= data_s1;
      endcase
    end
  end

  // Load sequencer
  wire drained = issue_idle && !beat_s1 && !write_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TV_LOAD_IDLE;
      slot <= {TV_SLOT_W{1'b0}};
      last_beat <= {TV_BEATS_W{1'b0}};
      dma_slot_valid <= {TV_SLOTS{1'b0}};
      dma_load_done <= 1'b0;
      dma_load_status <= TV_ERR_NONE;
    end else begin
      dma_load_done <= 1'b0;
      case (state)
        TV_LOAD_IDLE: begin
          if (start) begin
            slot <= reg_load_slot;
            last_beat <= start_beats - 1'b1;
            dma_slot_valid[reg_load_slot] <= 1'b0;
            state <= TV_LOAD_RUN;
          end
        end

        default: begin
          if (drained) begin
            dma_load_done <= 1'b1;
            if (bus_error) begin
              dma_load_status <= TV_ERR_LOAD_AXI;
            end else if (!crc_match) begin
              dma_load_status <= TV_ERR_LOAD_CRC;
            end else begin
              dma_load_status <= TV_ERR_NONE;
              dma_slot_valid[slot] <= 1'b1;
            end
            state <= TV_LOAD_IDLE;
          end
        end
      endcase
    end
  end

  tv_dma_slots u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (write_s2),
      .wr_slot       (slot),
      .wr_addr       (word_s2),
      .wr_data       (packed_word),
      .sched_slot_sel(sched_slot_sel),
      .rd_req        (rd_req),
      .rd_addr       (rd_addr),
      .dma_rd_gnt    (dma_rd_gnt),
      .dma_rd_rvalid (dma_rd_rvalid),
      .dma_rd_rdata  (dma_rd_rdata)
  );

endmodule
