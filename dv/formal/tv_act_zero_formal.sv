// Formal harness for the zero flags of tv_act
module tv_act_zero_formal #(
    parameter integer WORDS = 10
) (
    input logic         clk,
    input logic         rst_n,
    input logic         loop_rd_valid,
    input logic         loop_rd_buf,
    input logic [  9:0] loop_rd_word,
    input logic [  5:0] loop_rd_offset,
    input logic [ 63:0] loop_rd_mask,
    input logic         loop_rd_bcast,
    input logic [289:0] loop_rd_tag,
    input logic         col_stall,
    input logic         post_wr_valid,
    input logic         post_wr_buf,
    input logic [  9:0] post_wr_word,
    input logic [511:0] post_wr_data,
    input logic         sched_copy_wr_valid,
    input logic [  9:0] sched_copy_wr_word,
    input logic [511:0] sched_copy_wr_data,
    input logic         loop_zf_buf,
    input logic [  9:0] loop_zf_word,
    input logic         loop_zb_valid,
    input logic         loop_zb_buf,
    input logic [  9:0] loop_zb_word,
    input logic         track_buf,
    input logic [  9:0] track_word
);

  logic act_rd_ready;
  logic act_out_valid;
  logic [511:0] act_out_data;
  logic [289:0] act_out_tag;
  logic [63:0] act_zf_flags;
  logic act_zb_ready;
  logic act_zb_valid;
  logic [63:0] act_zb_zero;
  logic [255:0] act_zb_bits;

  tv_act #(
      .WORDS(WORDS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .loop_rd_valid      (loop_rd_valid),
      .act_rd_ready       (act_rd_ready),
      .loop_rd_buf        (loop_rd_buf),
      .loop_rd_word       (loop_rd_word),
      .loop_rd_offset     (loop_rd_offset),
      .loop_rd_mask       (loop_rd_mask),
      .loop_rd_bcast      (loop_rd_bcast),
      .loop_rd_tag        (loop_rd_tag),
      .col_stall          (col_stall),
      .act_out_valid      (act_out_valid),
      .act_out_data       (act_out_data),
      .act_out_tag        (act_out_tag),
      .post_wr_valid      (post_wr_valid),
      .post_wr_buf        (post_wr_buf),
      .post_wr_word       (post_wr_word),
      .post_wr_data       (post_wr_data),
      .sched_copy_wr_valid(sched_copy_wr_valid),
      .sched_copy_wr_word (sched_copy_wr_word),
      .sched_copy_wr_data (sched_copy_wr_data),
      .loop_zf_buf        (loop_zf_buf),
      .loop_zf_word       (loop_zf_word),
      .act_zf_flags       (act_zf_flags),
      .loop_zb_valid      (loop_zb_valid),
      .act_zb_ready       (act_zb_ready),
      .loop_zb_buf        (loop_zb_buf),
      .loop_zb_word       (loop_zb_word),
      .act_zb_valid       (act_zb_valid),
      .act_zb_zero        (act_zb_zero),
      .act_zb_bits        (act_zb_bits)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Tracked word, any one but the same in every cycle, and the bank rows
  // that keep it
  logic track_buf_q;
  logic [9:0] track_word_q;
  wire [8:0] track_row = track_word[9:1];

  always @(posedge clk) begin
    track_buf_q  <= track_buf;
    track_word_q <= track_word;
  end

  always @(*) begin
    if (started) assume (track_buf == track_buf_q && track_word == track_word_q);
    assume (track_word < 10'(WORDS));
    assume (dut.g_bank[0].u_ram.kept_row == track_row);
    assume (dut.g_bank[1].u_ram.kept_row == track_row);
    assume (dut.g_bank[2].u_ram.kept_row == track_row);
    assume (dut.g_bank[3].u_ram.kept_row == track_row);
  end

  // An address past the last word lands on the last row of its own bank
  function automatic logic [9:0] landing(input logic [9:0] word);
    return (word >= 10'(WORDS)) ? 10'(WORDS - 2) + {9'd0, word[0]} : word;
  endfunction

  // Both write ports may fire, and then the copy takes the port
  wire wr_valid = post_wr_valid || sched_copy_wr_valid;
  wire wr_buf = sched_copy_wr_valid ? 1'b0 : post_wr_buf;
  wire [9:0] wr_word = sched_copy_wr_valid ? sched_copy_wr_word : post_wr_word;
  wire [511:0] wr_data = sched_copy_wr_valid ? sched_copy_wr_data : post_wr_data;
  wire wr_hit = wr_valid && wr_buf == track_buf && landing(wr_word) == track_word;

  // Shadow of the tracked word. Its contents survive reset and its flag does
  // not, so the data is known from the first write after power-up on.
  logic flag_ref;
  logic written;
  logic known = 1'b0;
  logic [511:0] data_ref;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_ref <= 1'b0;
      written  <= 1'b0;
    end else if (wr_hit) begin
      flag_ref <= wr_data == '0;
      written  <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wr_hit) begin
      known <= 1'b1;
      data_ref <= wr_data;
    end
  end

  // Flags as stored
  wire [WORDS-1:0] flags = track_buf ? dut.zero_flags1 : dut.zero_flags0;
  wire flag_dut = flags[track_word];

  logic [511:0] kept_data;
  always @(*) begin
    case ({
      track_buf, track_word[0]
    })
      2'd0: kept_data = dut.g_bank[0].u_ram.kept_data;
      2'd1: kept_data = dut.g_bank[1].u_ram.kept_data;
      2'd2: kept_data = dut.g_bank[2].u_ram.kept_data;
      default: kept_data = dut.g_bank[3].u_ram.kept_data;
    endcase
  end

  // Window request of the previous cycle
  logic live_q;
  logic zf_buf_q;
  logic [9:0] zf_word_q;
  logic flag_q;

  always @(posedge clk) begin
    live_q <= rst_n;
    zf_buf_q <= loop_zf_buf;
    zf_word_q <= loop_zf_word;
    flag_q <= flag_ref;
  end

  // Byte-zero reads of the tracked word, three cycles to the port
  wire zb_fire = loop_zb_valid && act_zb_ready;
  wire zb_hit = zb_fire && loop_zb_buf == track_buf && landing(loop_zb_word) == track_word;

  logic [3:1] zb_pipe;
  logic [3:1] zb_known;
  logic [3:1] zb_written;
  logic [3:1] zb_flag;
  logic [511:0] zb_data[3:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zb_pipe <= '0;
    end else begin
      zb_pipe <= {zb_pipe[2:1], zb_hit};
    end
  end

  always @(posedge clk) begin
    zb_known <= {zb_known[2:1], known};
    zb_written <= {zb_written[2:1], written};
    zb_flag <= {zb_flag[2:1], flag_ref};
    zb_data[1] <= data_ref;
    zb_data[2] <= zb_data[1];
    zb_data[3] <= zb_data[2];
  end

  logic [63:0] zero_bytes;
  always @(*) begin
    for (int j = 0; j < 64; j++) zero_bytes[j] = zb_data[3][8*j+:8] == 8'd0;
  end

  always @(posedge clk) begin
    // Flag of the tracked word from its last write, cleared by reset
    assert (flag_dut == flag_ref);
    if (!rst_n) assert (dut.zero_flags0 == '0 && dut.zero_flags1 == '0 && act_zf_flags == '0);

    // Stored word against the shadow
    if (written) assert (known && flag_ref == (data_ref == '0));
    if (known) assert (kept_data == data_ref);

    // Window: the tracked flag one cycle late, zero past the last word
    if (rst_n && live_q) begin
      for (int k = 0; k < 64; k++) begin
        if ({1'b0, zf_word_q} + 11'(k) >= 11'(WORDS)) assert (!act_zf_flags[k]);
        if (zf_buf_q == track_buf && {1'b0, zf_word_q} + 11'(k) == {1'b0, track_word}) begin
          assert (act_zf_flags[k] == flag_q);
        end
      end
    end

    // Byte-zero read of the tracked word: its bytes as written, and all of
    // them zero exactly when its flag was set at the request
    if (rst_n && zb_pipe[3]) begin
      assert (act_zb_valid);
      if (zb_known[3]) assert (act_zb_zero == zero_bytes && act_zb_bits == zb_data[3][255:0]);
      if (zb_written[3]) assert ((&act_zb_zero) == zb_flag[3]);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (wr_hit && wr_data == '0 && written && !flag_ref);
      cover (wr_hit && wr_data != '0 && flag_ref);
      cover (wr_hit && wr_word >= 10'(WORDS) && wr_data == '0);
      cover (wr_hit && post_wr_valid && sched_copy_wr_valid);
      cover (live_q && zf_buf_q == track_buf && flag_q && track_word > zf_word_q &&
             {1'b0, zf_word_q} + 11'd63 >= 11'(WORDS));
      cover (zb_pipe[3] && zb_flag[3] && col_stall);
      cover (zb_pipe[3] && zb_known[3] && !zb_written[3] && !zb_flag[3] && (&act_zb_zero));
    end
    if (started) cover (!rst_n && live_q && flag_q);
  end

endmodule
