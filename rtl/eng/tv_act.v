// Activation buffers and read funnel.
// Two buffers, each split into an even-word and an odd-word one-port bank, so a
// read of words w and w+1 takes both banks of one buffer in one cycle. The RAM
// output is captured raw, then a two-stage funnel picks the 64 bytes at the
// requested offset (or broadcasts one byte) and applies the lane mask.
// The whole read pipeline freezes while col_stall is high. The RAM output is
// only good in the cycle after the read, so a copy of it is always kept and
// used when a stall holds the read past that cycle.
// Beside the data we keep one zero flag per word, shown to tv_loop as a window
// of 64 flags, and a byte-zero read that borrows bank cycles the reads leave
// free. The byte-zero read also returns the low bits of the word raw, which
// is how ring bitmap words are read.
module tv_act (
    clk,
    rst_n,
    loop_rd_valid,
    act_rd_ready,
    loop_rd_buf,
    loop_rd_word,
    loop_rd_offset,
    loop_rd_mask,
    loop_rd_bcast,
    loop_rd_tag,
    col_stall,
    act_out_valid,
    act_out_data,
    act_out_tag,
    post_wr_valid,
    post_wr_buf,
    post_wr_word,
    post_wr_data,
    sched_copy_wr_valid,
    sched_copy_wr_word,
    sched_copy_wr_data,
    loop_zf_buf,
    loop_zf_word,
    act_zf_flags,
    loop_zb_valid,
    act_zb_ready,
    loop_zb_buf,
    loop_zb_word,
    act_zb_valid,
    act_zb_zero,
    act_zb_bits
);

  `include "tv_defs.vh"
  `include "tv_act_defs.vh"

  // Words per buffer, even, from 4 to 768. The block uses the full 768; a
  // layout run may build the unit with fewer.
  parameter integer WORDS = TV_ACT_WORDS;

  input wire clk;
  input wire rst_n;

  // Reads from tv_loop
  input wire loop_rd_valid;
  output wire act_rd_ready;
  input wire loop_rd_buf;
  input wire [TV_ACT_ADDR_W-1:0] loop_rd_word;
  input wire [TV_OFFSET_W-1:0] loop_rd_offset;
  input wire [TV_LANES-1:0] loop_rd_mask;
  input wire loop_rd_bcast;
  input wire [TV_TAG_W-1:0] loop_rd_tag;

  // Column
  input wire col_stall;
  output reg act_out_valid;
  output reg [TV_WORD_W-1:0] act_out_data;
  output reg [TV_TAG_W-1:0] act_out_tag;

  // Writes from tv_post
  input wire post_wr_valid;
  input wire post_wr_buf;
  input wire [TV_ACT_ADDR_W-1:0] post_wr_word;
  input wire [TV_WORD_W-1:0] post_wr_data;

  // Feature copy into buffer 0
  input wire sched_copy_wr_valid;
  input wire [TV_ACT_ADDR_W-1:0] sched_copy_wr_word;
  input wire [TV_WORD_W-1:0] sched_copy_wr_data;

  // Zero flag window
  input wire loop_zf_buf;
  input wire [TV_ACT_ADDR_W-1:0] loop_zf_word;
  output reg [TV_ACT_ZF_WINDOW-1:0] act_zf_flags;

  // Byte-zero reads
  input wire loop_zb_valid;
  output wire act_zb_ready;
  input wire loop_zb_buf;
  input wire [TV_ACT_ADDR_W-1:0] loop_zb_word;
  output reg act_zb_valid;
  output reg [TV_WORD_BYTES-1:0] act_zb_zero;
  output reg [TV_CH_MAX-1:0] act_zb_bits;

  localparam integer COARSE_W = TV_ACT_COARSE_BYTES * 8;

  // Bank rows, and the last row and word
  localparam integer BANK_DEPTH = WORDS / 2;
  localparam integer ROW_LAST_N = BANK_DEPTH - 1;
  localparam integer WORD_LAST_N = WORDS - 1;
  localparam [TV_ACT_BANK_ADDR_W-1:0] ROW_LAST = ROW_LAST_N[TV_ACT_BANK_ADDR_W-1:0];
  localparam [TV_ACT_ADDR_W-1:0] WORD_LAST = WORD_LAST_N[TV_ACT_ADDR_W-1:0];

  // Word address to bank row, clamped
  function [TV_ACT_BANK_ADDR_W-1:0] bank_row;
    input [TV_ACT_ADDR_W-1:0] word;
    begin
      if (word > WORD_LAST) begin
        bank_row = ROW_LAST;
      end else begin
        bank_row = word[TV_ACT_ADDR_W-1:1];
      end
    end
  endfunction

  // Write port select
  // The copy and tv_post never write in the same cycle, so the copy simply
  // takes the port when it is active.
  wire                          wr_valid = post_wr_valid | sched_copy_wr_valid;
  wire                          wr_buf = sched_copy_wr_valid ? 1'b0 : post_wr_buf;
  wire [     TV_ACT_ADDR_W-1:0] wr_word = sched_copy_wr_valid ? sched_copy_wr_word : post_wr_word;
  wire [         TV_WORD_W-1:0] wr_data = sched_copy_wr_valid ? sched_copy_wr_data : post_wr_data;
  wire [TV_ACT_BANK_ADDR_W-1:0] wr_row = bank_row(wr_word);

  // Read accept
  wire                          advance = !col_stall;
  assign act_rd_ready = advance && !(wr_valid && (wr_buf == loop_rd_buf));
  wire rd_fire = loop_rd_valid && act_rd_ready;

  // Byte-zero accept
  // A byte-zero read takes one bank in a cycle that no term read or write to
  // its buffer wants. It may hit a bank that a held term read used, which is
  // safe because that read works from the hold register by then.
  assign act_zb_ready = !rd_fire && !(wr_valid && (wr_buf == loop_zb_buf));
  wire zb_fire = loop_zb_valid && act_zb_ready;
  wire [TV_ACT_BANK_ADDR_W-1:0] zb_row = bank_row(loop_zb_word);

  // Read rows. w+1 wraps at 1024, so a word of -1 still fetches word 0.
  wire [TV_ACT_ADDR_W-1:0] rd_word_next = loop_rd_word + 1'b1;
  wire [TV_ACT_BANK_ADDR_W-1:0] rd_row_even = loop_rd_word[0] ? bank_row(
      rd_word_next
  ) : bank_row(
      loop_rd_word
  );
  wire [TV_ACT_BANK_ADDR_W-1:0] rd_row_odd = loop_rd_word[0] ? bank_row(
      loop_rd_word
  ) : bank_row(
      rd_word_next
  );

  // Banks
  wire [TV_WORD_W-1:0] ram_rdata[0:3];

  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      localparam BANK_BUF = (b >= 2) ? 1'b1 : 1'b0;
      localparam BANK_ODD = (b % 2 == 1) ? 1'b1 : 1'b0;
      wire rd_sel = rd_fire && (loop_rd_buf == BANK_BUF);
      wire wr_sel = wr_valid && (wr_buf == BANK_BUF) && (wr_word[0] == BANK_ODD);
      wire zb_sel = zb_fire && (loop_zb_buf == BANK_BUF) && (loop_zb_word[0] == BANK_ODD);
      wire [TV_ACT_BANK_ADDR_W-1:0] rd_row = BANK_ODD ? rd_row_odd : rd_row_even;

      tv_ram_sp #(
          .WIDTH (TV_WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(TV_ACT_BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (rd_sel | wr_sel | zb_sel),
          .we   (wr_sel),
          .addr (wr_sel ? wr_row : (zb_sel ? zb_row : rd_row)),
          .wdata(wr_data),
          .rdata(ram_rdata[b])
      );
    end
  endgenerate

  // Stage 1: RAM access
  reg                   s1_valid;
  reg                   s1_fresh;
  reg                   s1_buf;
  reg                   s1_odd;
  reg [TV_OFFSET_W-1:0] s1_offset;
  reg [   TV_LANES-1:0] s1_mask;
  reg                   s1_bcast;
  reg [   TV_TAG_W-1:0] s1_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_fresh <= 1'b0;
    end else begin
      if (advance) begin
        s1_valid <= rd_fire;
      end
      s1_fresh <= rd_fire;
    end
  end

  always @(posedge clk) begin
    if (advance && rd_fire) begin
      s1_buf    <= loop_rd_buf;
      s1_odd    <= loop_rd_word[0];
      s1_offset <= loop_rd_offset;
      s1_mask   <= loop_rd_mask;
      s1_bcast  <= loop_rd_bcast;
      s1_tag    <= loop_rd_tag;
    end
  end

  // Read data hold
  // The banks promise their output for one cycle only, and a post write or a
  // byte-zero read of the same bank during a stall may replace it. We copy the pair in that cycle
  // whatever col_stall does and read the copy once the stall ends.
  wire [TV_WORD_W-1:0] s1_even_ram = s1_buf ? ram_rdata[2] : ram_rdata[0];
  wire [TV_WORD_W-1:0] s1_odd_ram = s1_buf ? ram_rdata[3] : ram_rdata[1];
  reg  [TV_WORD_W-1:0] s1_even_hold;
  reg  [TV_WORD_W-1:0] s1_odd_hold;

  always @(posedge clk) begin
    if (s1_fresh) begin
      s1_even_hold <= s1_even_ram;
      s1_odd_hold  <= s1_odd_ram;
    end
  end

  wire [  TV_WORD_W-1:0] s1_even_word = s1_fresh ? s1_even_ram : s1_even_hold;
  wire [  TV_WORD_W-1:0] s1_odd_word = s1_fresh ? s1_odd_ram : s1_odd_hold;

  // Stage 2: raw capture of the pair
  reg                    s2_valid;
  reg                    s2_odd;
  reg  [TV_OFFSET_W-1:0] s2_offset;
  reg  [   TV_LANES-1:0] s2_mask;
  reg                    s2_bcast;
  reg  [   TV_TAG_W-1:0] s2_tag;
  reg  [  TV_WORD_W-1:0] s2_even_word;
  reg  [  TV_WORD_W-1:0] s2_odd_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && s1_valid) begin
      s2_odd       <= s1_odd;
      s2_offset    <= s1_offset;
      s2_mask      <= s1_mask;
      s2_bcast     <= s1_bcast;
      s2_tag       <= s1_tag;
      s2_even_word <= s1_even_word;
      s2_odd_word  <= s1_odd_word;
    end
  end

  // Stage 3: pair order and coarse shift by eight-byte steps
  wire [2*TV_WORD_W-1:0] s2_pair = s2_odd ? {s2_even_word, s2_odd_word} :
      {s2_odd_word, s2_even_word};
  wire [COARSE_W-1:0] s2_coarse = s2_pair[{1'b0, s2_offset[5:3], 6'd0}+:COARSE_W];

  reg s3_valid;
  reg [2:0] s3_fine;
  reg [TV_LANES-1:0] s3_mask;
  reg s3_bcast;
  reg [TV_TAG_W-1:0] s3_tag;
  reg [COARSE_W-1:0] s3_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (advance) begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && s2_valid) begin
      s3_fine  <= s2_offset[2:0];
      s3_mask  <= s2_mask;
      s3_bcast <= s2_bcast;
      s3_tag   <= s2_tag;
      s3_bytes <= s2_coarse;
    end
  end

  // Stage 4: fine shift, broadcast and lane mask
  wire [TV_WORD_W-1:0] s3_shifted = s3_bytes[{4'd0, s3_fine, 3'd0}+:TV_WORD_W];
  wire [TV_WORD_W-1:0] s3_picked = s3_bcast ? {TV_LANES{s3_shifted[7:0]}} : s3_shifted;
  reg [TV_WORD_W-1:0] s3_masked;

  integer lane;
  always @(*) begin
    for (lane = 0; lane < TV_LANES; lane = lane + 1) begin
      s3_masked[lane*8+:8] = s3_mask[lane] ? 8'd0 : s3_picked[lane*8+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_out_valid <= 1'b0;
    end else if (advance) begin
      act_out_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && s3_valid) begin
      act_out_data <= s3_masked;
      act_out_tag  <= s3_tag;
    end
  end

  // Zero flags
  // A write above the last word lands in the last row of its bank, so its
  // flag goes to that word as well.
  wire [TV_ACT_ADDR_W-1:0] wr_flag_word = {wr_row, wr_word[0]};
  wire wr_zero = ~|wr_data;
  reg [WORDS-1:0] zero_flags0;
  reg [WORDS-1:0] zero_flags1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_flags0 <= {WORDS{1'b0}};
      zero_flags1 <= {WORDS{1'b0}};
    end else if (wr_valid) begin
      if (wr_buf) begin
        zero_flags1[wr_flag_word] <= wr_zero;
      end else begin
        zero_flags0[wr_flag_word] <= wr_zero;
      end
    end
  end

  // Flag window
  // We shift right by the word address, top bit first, and keep after each
  // stage only the bits that the lower stages can still bring into the
  // window. The stages narrow from 575 bits to 64, which costs far less than
  // a 768:1 mux per window bit.
  localparam integer SPAN_W = (1 << TV_ACT_ADDR_W) + TV_ACT_ZF_WINDOW - 1;

  wire [ WORDS-1:0] zf_flags = loop_zf_buf ? zero_flags1 : zero_flags0;
  wire [SPAN_W-1:0] zf_span = {{(SPAN_W - WORDS) {1'b0}}, zf_flags};

  genvar s;
  generate
    for (s = 0; s < TV_ACT_ADDR_W; s = s + 1) begin : g_shift
      localparam integer STEP = 1 << s;
      localparam integer OUT_W = TV_ACT_ZF_WINDOW + STEP - 1;
      wire [OUT_W+STEP-1:0] in_bits;
      wire [OUT_W-1:0] out_bits = loop_zf_word[s] ? in_bits[STEP+:OUT_W] : in_bits[OUT_W-1:0];
      if (s == TV_ACT_ADDR_W - 1) begin : g_top
        assign in_bits = zf_span;
      end else begin : g_lower
        assign in_bits = g_shift[s+1].out_bits;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_zf_flags <= {TV_ACT_ZF_WINDOW{1'b0}};
    end else begin
      act_zf_flags <= g_shift[0].out_bits;
    end
  end

  // Byte-zero read: RAM output, raw capture, zero test
  reg                     zb_s1_valid;
  reg [              1:0] zb_s1_bank;
  reg                     zb_s2_valid;
  reg [    TV_WORD_W-1:0] zb_s2_word;
  reg [TV_WORD_BYTES-1:0] zb_s2_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zb_s1_valid  <= 1'b0;
      zb_s2_valid  <= 1'b0;
      act_zb_valid <= 1'b0;
    end else begin
      zb_s1_valid  <= zb_fire;
      zb_s2_valid  <= zb_s1_valid;
      act_zb_valid <= zb_s2_valid;
    end
  end

  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < TV_WORD_BYTES; byte_index = byte_index + 1) begin
      zb_s2_zero[byte_index] = ~|zb_s2_word[byte_index*8+:8];
    end
  end

  always @(posedge clk) begin
    if (zb_fire) begin
      zb_s1_bank <= {loop_zb_buf, loop_zb_word[0]};
    end
    if (zb_s1_valid) begin
      zb_s2_word <= ram_rdata[zb_s1_bank];
    end
    if (zb_s2_valid) begin
      act_zb_zero <= zb_s2_zero;
      act_zb_bits <= zb_s2_word[TV_CH_MAX-1:0];
    end
  end

endmodule
