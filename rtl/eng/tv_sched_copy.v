// Feature copy from a channel ring into activation buffer 0. Ring rows come
// in groups that fill one word of each of the 2^LX0 sub-planes of one row
// phase, land in an 8 x 64-byte staging array and leave one word per cycle
// while the next group arrives. The array is filled row-wise and read
// column-wise on alternate groups, so each arriving row takes exactly the
// bytes the previous group has just written out. A streaming copy keeps only
// the newest frame of each row, writes it as one word into layer 0's ring and
// follows it with the slot's bitmap word when that ring carries one.
module tv_sched_copy (
    clk,
    rst_n,
    start,
    stream,
    bitmap,
    base,
    ly0,
    lx0,
    sub_rows,
    sub_words,
    chan,
    ring_rd_valid,
    ring_rd_ready,
    ring_rd_chan,
    ring_rd_band,
    ring_rvalid,
    ring_rdata,
    wr_valid,
    wr_word,
    wr_data,
    rows_done,
    busy,
    zero
);

  `include "tv_defs.vh"
  `include "tv_sched_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire stream;
  input wire bitmap;
  input wire [TV_ACT_ADDR_W-1:0] base;
  input wire [1:0] ly0;
  input wire [1:0] lx0;
  input wire [5:0] sub_rows;
  input wire [5:0] sub_words;
  input wire chan;
  output wire ring_rd_valid;
  input wire ring_rd_ready;
  output wire ring_rd_chan;
  output wire [5:0] ring_rd_band;
  input wire ring_rvalid;
  input wire [511:0] ring_rdata;
  output reg wr_valid;
  output reg [9:0] wr_word;
  output reg [511:0] wr_data;
  output wire rows_done;
  output wire busy;
  output reg zero;

  localparam integer PY_W = 3;
  localparam integer Q_W = 3;
  localparam integer LINE_W = TV_FEAT_BANDS * TV_ACT_W;

  // Copy state
  reg                      active;
  reg                      copy_chan;
  reg                      copy_stream;
  reg                      copy_bitmap;
  reg  [TV_ACT_ADDR_W-1:0] stream_word;
  reg                      stream_write;
  reg                      bitmap_write;
  reg  [       LINE_W-1:0] stream_line;
  wire [          Q_W-1:0] group_last = (3'd1 << lx0) - 3'd1;
  wire [TV_ACT_ADDR_W-1:0] py_stride = {4'd0, sub_words} << lx0;

  // Issue walker
  reg                      issue_active;
  // write_ahead is the number of cycles until the write-out of the last issued
  // group would end if the ring answered one cycle after each read. Arrivals
  // keep the issue spacing, so holding a group's first read until that
  // write-out has started keeps every row off staging bytes still waiting to
  // go out, whatever the ring latency.
  reg  [              4:0] write_ahead;
  reg  [         PY_W-1:0] issue_py;
  reg  [ TV_SUBROWS_W-1:0] issue_row;
  reg  [          Q_W-1:0] issue_q;

  wire                     issue_fire = ring_rd_valid && ring_rd_ready;
  wire                     issue_py_end = (issue_row == sub_rows - 1'b1);
  wire                     issue_group_end = (issue_q == group_last) || issue_py_end;
  wire                     issue_all_end = issue_py_end && (issue_py == (3'd1 << ly0) - 3'd1);
  wire [              4:0] group_size = {1'b0, group_last} + 5'd1;
  wire                     issue_hold = (issue_q == {Q_W{1'b0}}) && (write_ahead > group_size);

  assign ring_rd_valid = issue_active && !issue_hold;
  assign ring_rd_chan  = copy_chan;
  assign ring_rd_band  = (issue_row << ly0) | {3'd0, issue_py};

  // Arrival walker
  reg  [         PY_W-1:0] arrive_py;
  reg  [ TV_SUBROWS_W-1:0] arrive_row;
  reg  [          Q_W-1:0] arrive_q;
  reg  [TV_SUBWORDS_W-1:0] arrive_group;
  reg  [TV_ACT_ADDR_W-1:0] arrive_py_base;
  reg                      arrive_orient;
  reg  [   TV_SUBROWS_W:0] arrive_count;

  wire                     arrive_py_end = (arrive_row == sub_rows - 1'b1);
  wire                     arrive_group_end = (arrive_q == group_last) || arrive_py_end;

  assign rows_done = (arrive_count == TV_FEAT_BANDS[TV_SUBROWS_W:0]);

  // Write-out jobs: one running, one waiting
  reg job_active;
  reg job_orient;
  reg [Q_W-1:0] job_rows_last;
  reg [Q_W-1:0] job_px;
  reg [TV_ACT_ADDR_W-1:0] job_word;
  reg wait_valid;
  reg wait_orient;
  reg [Q_W-1:0] wait_rows_last;
  reg [TV_ACT_ADDR_W-1:0] wait_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      copy_chan <= 1'b0;
      copy_stream <= 1'b0;
      stream_word <= {TV_ACT_ADDR_W{1'b0}};
      stream_write <= 1'b0;
      issue_active <= 1'b0;
      write_ahead <= 5'd0;
      issue_py <= {PY_W{1'b0}};
      issue_row <= {TV_SUBROWS_W{1'b0}};
      issue_q <= {Q_W{1'b0}};
      arrive_py <= {PY_W{1'b0}};
      arrive_row <= {TV_SUBROWS_W{1'b0}};
      arrive_q <= {Q_W{1'b0}};
      arrive_group <= {TV_SUBWORDS_W{1'b0}};
      arrive_py_base <= {TV_ACT_ADDR_W{1'b0}};
      arrive_orient <= 1'b0;
      arrive_count <= {(TV_SUBROWS_W + 1) {1'b0}};
      copy_bitmap <= 1'b0;
      bitmap_write <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
      copy_chan <= chan;
      copy_stream <= stream;
      copy_bitmap <= stream && bitmap;
      stream_word <= base;
      stream_write <= 1'b0;
      bitmap_write <= 1'b0;
      issue_active <= 1'b1;
      write_ahead <= 5'd0;
      issue_py <= {PY_W{1'b0}};
      issue_row <= {TV_SUBROWS_W{1'b0}};
      issue_q <= {Q_W{1'b0}};
      arrive_py <= {PY_W{1'b0}};
      arrive_row <= {TV_SUBROWS_W{1'b0}};
      arrive_q <= {Q_W{1'b0}};
      arrive_group <= {TV_SUBWORDS_W{1'b0}};
      arrive_py_base <= base;
      arrive_orient <= 1'b0;
      arrive_count <= {(TV_SUBROWS_W + 1) {1'b0}};
    end else begin
      // Band order py, row gives the ring step's byte order directly
      stream_write <= copy_stream && ring_rvalid &&
          (arrive_count == TV_FEAT_BANDS[TV_SUBROWS_W:0] - 1'b1);
      bitmap_write <= stream_write && copy_bitmap;

      // Issue side
      if (issue_fire) begin
        if (issue_all_end) begin
          issue_active <= 1'b0;
        end
        if (issue_group_end) begin
          issue_q <= {Q_W{1'b0}};
        end else begin
          issue_q <= issue_q + 1'b1;
        end
        if (issue_py_end) begin
          issue_row <= {TV_SUBROWS_W{1'b0}};
          issue_py  <= issue_py + 1'b1;
        end else begin
          issue_row <= issue_row + 1'b1;
        end
      end

      // Write-out schedule in issue time
      if (issue_fire && issue_group_end) begin
        write_ahead <= ((write_ahead > 5'd1) ? write_ahead : 5'd1) + group_size - 5'd1;
      end else if (write_ahead != 5'd0) begin
        write_ahead <= write_ahead - 1'b1;
      end

      // Arrival side
      if (ring_rvalid) begin
        arrive_count <= arrive_count + 1'b1;
        if (arrive_group_end) begin
          arrive_q <= {Q_W{1'b0}};
          arrive_orient <= !arrive_orient;
        end else begin
          arrive_q <= arrive_q + 1'b1;
        end
        if (arrive_py_end) begin
          arrive_row <= {TV_SUBROWS_W{1'b0}};
          arrive_py <= arrive_py + 1'b1;
          arrive_group <= {TV_SUBWORDS_W{1'b0}};
          arrive_py_base <= arrive_py_base + py_stride;
        end else begin
          arrive_row <= arrive_row + 1'b1;
          if (arrive_q == group_last) begin
            arrive_group <= arrive_group + 1'b1;
          end
        end
      end

      if (!issue_active && rows_done && !job_active && !wait_valid && !stream_write &&
          !bitmap_write) begin
        active <= 1'b0;
      end
    end
  end

  assign busy = active;

  // Write-out sequencing
  wire job_finish = job_active && (job_px == group_last);
  wire new_job = ring_rvalid && arrive_group_end && !copy_stream;
  wire load_wait = wait_valid && (!job_active || job_finish);
  wire load_new = new_job && !wait_valid && (!job_active || job_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_orient <= 1'b0;
      job_rows_last <= {Q_W{1'b0}};
      job_px <= {Q_W{1'b0}};
      job_word <= {TV_ACT_ADDR_W{1'b0}};
      wait_valid <= 1'b0;
      wait_orient <= 1'b0;
      wait_rows_last <= {Q_W{1'b0}};
      wait_word <= {TV_ACT_ADDR_W{1'b0}};
    end else begin
      if (load_wait) begin
        job_active <= 1'b1;
        job_orient <= wait_orient;
        job_rows_last <= wait_rows_last;
        job_px <= {Q_W{1'b0}};
        job_word <= wait_word;
      end else if (load_new) begin
        job_active <= 1'b1;
        job_orient <= arrive_orient;
        job_rows_last <= arrive_q;
        job_px <= {Q_W{1'b0}};
        job_word <= arrive_py_base + {4'd0, arrive_group};
      end else if (job_finish) begin
        job_active <= 1'b0;
      end else if (job_active) begin
        job_px   <= job_px + 1'b1;
        job_word <= job_word + {4'd0, sub_words};
      end

      if (new_job && !load_new) begin
        wait_valid <= 1'b1;
        wait_orient <= arrive_orient;
        wait_rows_last <= arrive_q;
        wait_word <= arrive_py_base + {4'd0, arrive_group};
      end else if (load_wait) begin
        wait_valid <= 1'b0;
      end
    end
  end

  // Staging array
  reg  [    TV_WORD_W-1:0] stage       [0:TV_SCHED_STAGE_WORDS-1];

  // Per level L (G = 2^L phases of P = 64 >> L bytes): the ring row sorted by
  // column phase, each phase repeated G times, the byte lanes of one segment,
  // and the gather of one column word.
  wire [    TV_WORD_W-1:0] phase_sorted[          0:TV_LEVEL_MAX];
  wire [    TV_WORD_W-1:0] phase_spread[          0:TV_LEVEL_MAX] [0:TV_SCHED_STAGE_WORDS-1];
  wire [TV_WORD_BYTES-1:0] arrive_lanes[          0:TV_LEVEL_MAX];
  wire [TV_WORD_BYTES-1:0] keep_lanes  [          0:TV_LEVEL_MAX];
  wire [    TV_WORD_W-1:0] column_word [          0:TV_LEVEL_MAX];

  genvar gl, gi, gb;
  generate
    for (gl = 0; gl <= TV_LEVEL_MAX; gl = gl + 1) begin : g_level
      localparam integer PHASES = 1 << gl;
      localparam integer PITCH = TV_WORD_BYTES >> gl;

      for (gb = 0; gb < TV_WORD_BYTES; gb = gb + 1) begin : g_byte
        localparam integer SEGMENT_INDEX = gb / PITCH;
        localparam [2:0] SEGMENT = SEGMENT_INDEX[2:0];
        assign phase_sorted[gl][gb*8+:8] = ring_rdata[((gb%PITCH)*PHASES+gb/PITCH)*8+:8];
        assign arrive_lanes[gl][gb] = (arrive_q == SEGMENT);
        if (SEGMENT == 3'd0) begin : g_first
          assign keep_lanes[gl][gb] = 1'b1;
        end else begin : g_later
          assign keep_lanes[gl][gb] = (job_rows_last >= SEGMENT);
        end
      end

      for (gi = 0; gi < TV_SCHED_STAGE_WORDS; gi = gi + 1) begin : g_slot
        if (gi < PHASES) begin : g_used
          assign phase_spread[gl][gi] = {PHASES{phase_sorted[gl][gi*PITCH*8+:PITCH*8]}};
          assign column_word[gl][gi*PITCH*8+:PITCH*8] = stage[gi][job_px*PITCH*8+:PITCH*8];
        end else begin : g_unused
          assign phase_spread[gl][gi] = {TV_WORD_W{1'b0}};
        end
      end
    end
  endgenerate

  // Fill: rows go to one segment of every slot, or to one whole slot
  wire [TV_WORD_W-1:0] arrive_mask;

  generate
    for (gb = 0; gb < TV_WORD_BYTES; gb = gb + 1) begin : g_mask
      assign arrive_mask[gb*8+:8] = {8{arrive_lanes[lx0][gb]}};
    end
    for (gi = 0; gi < TV_SCHED_STAGE_WORDS; gi = gi + 1) begin : g_fill
      localparam [2:0] SLOT = gi;
      always @(posedge clk) begin
        if (ring_rvalid) begin
          if (arrive_orient) begin
            if (arrive_q == SLOT) begin
              stage[gi] <= phase_sorted[lx0];
            end
          end else if (SLOT == 3'd0 || group_last >= SLOT) begin
            stage[gi] <= (stage[gi] & ~arrive_mask) | (phase_spread[lx0][gi] & arrive_mask);
          end
        end
      end
    end
  endgenerate

  // Gather: a whole slot, or one segment from every slot
  wire [TV_WORD_W-1:0] gather_raw = job_orient ? column_word[lx0] : stage[job_px];
  wire [TV_WORD_W-1:0] gather;

  generate
    for (gb = 0; gb < TV_WORD_BYTES; gb = gb + 1) begin : g_gather
      assign gather[gb*8+:8] = keep_lanes[lx0][gb] ? gather_raw[gb*8+:8] : 8'd0;
    end
  endgenerate

  // Newest frame of each band
  always @(posedge clk) begin
    if (ring_rvalid && copy_stream) begin
      stream_line <= {ring_rdata[TV_WORD_W-1-:TV_ACT_W], stream_line[LINE_W-1:TV_ACT_W]};
    end
  end

  // The zero bit is taken with the step, so the bitmap word behind it and
  // tv_loop see the same value
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_word <= {TV_ACT_ADDR_W{1'b0}};
      wr_data <= {TV_WORD_W{1'b0}};
      zero <= 1'b0;
    end else begin
      wr_valid <= job_active || stream_write || bitmap_write;
      if (stream_write) begin
        zero <= (stream_line == {LINE_W{1'b0}});
      end
      if (bitmap_write) begin
        wr_word <= stream_word + 1'b1;
        wr_data <= {{(TV_WORD_W - 1) {1'b0}}, zero};
      end else if (stream_write) begin
        wr_word <= stream_word;
        wr_data <= {{(TV_WORD_W - LINE_W) {1'b0}}, stream_line};
      end else if (job_active) begin
        wr_word <= job_word;
        wr_data <= gather;
      end
    end
  end

endmodule
