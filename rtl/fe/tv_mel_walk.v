// Mel table walk and band accumulators.
// The table is prefetched in order into a small entry queue and matched against
// the bin at the head of the bin queue, one entry or one bin per cycle. Each
// matching entry multiplies both channels' bin power by its weight and adds
// the truncated product into the band accumulator. When the last bin is done
// the walk flushes and holds the frame until the band stage has read it.
module tv_mel_walk (
    clk,
    rst_n,
    reg_run,
    table_length_field,
    reg_mtab_wr,
    reg_mtab_rd,
    reg_mtab_addr,
    reg_mtab_wdata,
    mel_mtab_rdata,
    mel_mtab_rvalid,
    bin_valid,
    bin_pop,
    bin_index,
    bin_last,
    bin_exp0,
    bin_exp1,
    bin_power0,
    bin_power1,
    acc_full,
    frame_exp0,
    frame_exp1,
    acc_release,
    acc_rd_valid,
    acc_rd_chan,
    acc_rd_band,
    acc_rd_data
);

  `include "tv_defs.vh"
  `include "tv_mel_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire reg_run;
  input wire [9:0] table_length_field;
  input wire reg_mtab_wr;
  input wire reg_mtab_rd;
  input wire [TV_MEL_TAB_ADDR_W-1:0] reg_mtab_addr;
  input wire [31:0] reg_mtab_wdata;
  output reg [31:0] mel_mtab_rdata;
  output reg mel_mtab_rvalid;
  input wire bin_valid;
  output wire bin_pop;
  input wire [8:0] bin_index;
  input wire bin_last;
  input wire [3:0] bin_exp0;
  input wire [3:0] bin_exp1;
  input wire [47:0] bin_power0;
  input wire [47:0] bin_power1;
  output wire acc_full;
  output reg [3:0] frame_exp0;
  output reg [3:0] frame_exp1;
  input wire acc_release;
  input wire acc_rd_valid;
  input wire acc_rd_chan;
  input wire [5:0] acc_rd_band;
  output reg [56:0] acc_rd_data;

  localparam [1:0] StateRun = 2'd0;
  localparam [1:0] StateFlush = 2'd1;
  localparam [1:0] StateFull = 2'd2;

  reg [1:0] state;
  reg [TV_MEL_LEN_W-1:0] pointer;
  reg walk_read_q;
  reg apb_read_q;

  // Table port
  wire apb_write = reg_mtab_wr & ~reg_run;
  wire apb_access = reg_mtab_wr | reg_mtab_rd;
  wire [31:0] table_rdata;
  wire [     TV_MEL_LEN_W-1:0] table_length = (table_length_field > TV_MEL_LEN_MAX) ?
      TV_MEL_LEN_MAX : table_length_field;

  // Entry queue
  wire entry_valid;
  // Bit 15 of an entry is reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TV_MEL_ENTQ_ADDR_W:0] entry_level;
  // Credits keep the queue from overflowing, so its ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire entry_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TV_BIN_W-1:0] entry_bin = entry[TV_MEL_ENT_BIN_LSB+:TV_BIN_W];
  wire [TV_BAND_W-1:0] entry_band = entry[TV_MEL_ENT_BAND_LSB+:TV_BAND_W];
  wire [TV_MEL_WEIGHT_W-1:0] entry_weight = entry[TV_MEL_ENT_WEIGHT_LSB+:TV_MEL_WEIGHT_W];

  // Products and accumulation
  reg valid_m1;
  reg [TV_BAND_W-1:0] band_m1;
  reg valid_m2;
  reg [TV_BAND_W-1:0] band_m2;
  wire [TV_MEL_TERM_W-1:0] term0_m2;
  wire [TV_MEL_TERM_W-1:0] term1_m2;
  reg valid_a1;
  reg bypass_a1;
  reg [TV_BAND_W-1:0] band_a1;
  wire [TV_MEL_ACC_W-1:0] acc_word0;
  wire [TV_MEL_ACC_W-1:0] acc_word1;

  wire pipe_busy = valid_m1 | valid_m2 | valid_a1;
  wire clear0 = acc_rd_valid & ~acc_rd_chan;
  wire clear1 = acc_rd_valid & acc_rd_chan;

  // Matching
  wire running = (state == StateRun);
  wire no_more_reads = (pointer >= table_length);
  wire exhausted = no_more_reads & ~entry_valid & ~walk_read_q;
  wire entry_match = entry_valid && (entry_bin == bin_index);
  wire entry_behind = entry_valid && (entry_bin < bin_index);
  wire bin_done = running && bin_valid && ((entry_valid && !entry_match && !entry_behind) ||
      exhausted);
  wire entry_pop = (running && bin_valid && (entry_match || entry_behind)) ||
      (state == StateFlush && entry_valid);
  wire issue = running && bin_valid && entry_match && (entry_band <= TV_MEL_LAST_BAND);
  // Prefetch only while a bin waits, so a table written between frames is never
  // read ahead of time
  wire walk_read = running && bin_valid && !no_more_reads && !apb_access &&
      ({1'b0, entry_level} + {2'b00, walk_read_q} < TV_MEL_ENTQ_DEPTH[TV_MEL_ENTQ_ADDR_W+1:0]);

  assign bin_pop  = bin_done;
  assign acc_full = (state == StateFull);

  // Walk state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StateRun;
      pointer <= {TV_MEL_LEN_W{1'b0}};
      walk_read_q <= 1'b0;
      frame_exp0 <= 4'd0;
      frame_exp1 <= 4'd0;
    end else begin
      walk_read_q <= walk_read;
      if (walk_read) begin
        pointer <= pointer + 1'b1;
      end
      case (state)
        StateRun: begin
          if (bin_done && bin_last) begin
            state <= StateFlush;
            frame_exp0 <= bin_exp0;
            frame_exp1 <= bin_exp1;
          end
        end
        StateFlush: begin
          if (!entry_valid && !walk_read_q && !pipe_busy) begin
            state <= StateFull;
          end
        end
        default: begin
          if (acc_release) begin
            state   <= StateRun;
            pointer <= {TV_MEL_LEN_W{1'b0}};
          end
        end
      endcase
    end
  end

  tv_ram_sp #(
      .WIDTH (32),
      .DEPTH (TV_MEL_TAB_DEPTH),
      .ADDR_W(TV_MEL_TAB_ADDR_W)
  ) u_table (
      .clk  (clk),
      .en   (apb_write | reg_mtab_rd | walk_read),
      .we   (apb_write),
      .addr (apb_access ? reg_mtab_addr : pointer[TV_MEL_TAB_ADDR_W-1:0]),
      .wdata(reg_mtab_wdata),
      .rdata(table_rdata)
  );

  // APB read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_read_q <= 1'b0;
      mel_mtab_rvalid <= 1'b0;
      mel_mtab_rdata <= 32'd0;
    end else begin
      apb_read_q <= reg_mtab_rd;
      mel_mtab_rvalid <= apb_read_q;
      if (apb_read_q) begin
        mel_mtab_rdata <= table_rdata;
      end
    end
  end

  tv_fifo #(
      .WIDTH (32),
      .DEPTH (TV_MEL_ENTQ_DEPTH),
      .ADDR_W(TV_MEL_ENTQ_ADDR_W)
  ) u_entries (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(walk_read_q),
      .push_ready(entry_push_ready),
      .push_data (table_rdata),
      .pop_valid (entry_valid),
      .pop_ready (entry_pop),
      .pop_data  (entry),
      .level     (entry_level)
  );

  // Weighted power
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1  <= 1'b0;
      valid_m2  <= 1'b0;
      valid_a1  <= 1'b0;
      bypass_a1 <= 1'b0;
    end else begin
      valid_m1  <= issue;
      valid_m2  <= valid_m1;
      valid_a1  <= valid_m2;
      bypass_a1 <= valid_m2 && valid_a1 && (band_a1 == band_m2);
    end
  end

  // Band of each stage
  always @(posedge clk) begin
    band_m1 <= entry_band;
    band_m2 <= band_m1;
    band_a1 <= band_m2;
  end

  tv_mel_weigh u_weigh0 (
      .clk         (clk),
      .bin_power   (bin_power0),
      .entry_weight(entry_weight),
      .term_m2     (term0_m2)
  );

  tv_mel_weigh u_weigh1 (
      .clk         (clk),
      .bin_power   (bin_power1),
      .entry_weight(entry_weight),
      .term_m2     (term1_m2)
  );

  tv_mel_acc u_acc0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .band_m2  (band_m2),
      .term_m2  (term0_m2),
      .valid_a1 (valid_a1),
      .bypass_a1(bypass_a1),
      .band_a1  (band_a1),
      .rd_valid (clear0),
      .rd_band  (acc_rd_band),
      .rd_data  (acc_word0)
  );

  tv_mel_acc u_acc1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .band_m2  (band_m2),
      .term_m2  (term1_m2),
      .valid_a1 (valid_a1),
      .bypass_a1(bypass_a1),
      .band_a1  (band_a1),
      .rd_valid (clear1),
      .rd_band  (acc_rd_band),
      .rd_data  (acc_word1)
  );

  // Read for the band stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_rd_data <= {TV_MEL_ACC_W{1'b0}};
    end else if (acc_rd_valid) begin
      acc_rd_data <= acc_rd_chan ? acc_word1 : acc_word0;
    end
  end

endmodule
