// Interface checker for tv_fft, bound into every instance
module tv_fft_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fft_in_ready,
    input logic        pcm_frame_valid,
    input logic        pcm_frame_first,
    input logic        pcm_frame_last,
    input logic [ 3:0] pcm_frame_exp0,
    input logic [ 3:0] pcm_frame_exp1,
    input logic        fft_bin_valid,
    input logic        mel_bin_ready,
    input logic [ 8:0] fft_bin_index,
    input logic        fft_bin_last,
    input logic [23:0] fft_bin_re0,
    input logic [23:0] fft_bin_im0,
    input logic [23:0] fft_bin_re1,
    input logic [23:0] fft_bin_im1,
    input logic [ 3:0] fft_bin_exp0,
    input logic [ 3:0] fft_bin_exp1,
    input logic        split_issue,
    input logic        split_write,
    input logic        split_reading,
    input logic [ 8:0] split_read_bin
);

  wire frame_start = pcm_frame_valid && pcm_frame_first;
  wire bin_fire = fft_bin_valid && mel_bin_ready;
  wire [113:0] bin_fields = {
    fft_bin_index,
    fft_bin_last,
    fft_bin_re0,
    fft_bin_im0,
    fft_bin_re1,
    fft_bin_im1,
    fft_bin_exp0,
    fft_bin_exp1
  };

  // Last cycle's values
  logic valid_q;
  logic last_q;
  logic [7:0] exp_q;
  logic [113:0] bin_q;

  always_ff @(posedge clk) begin
    valid_q <= pcm_frame_valid;
    last_q  <= pcm_frame_last;
    exp_q   <= {pcm_frame_exp0, pcm_frame_exp1};
    bin_q   <= bin_fields;
  end

  wire exp_same = ({pcm_frame_exp0, pcm_frame_exp1} == exp_q);
  wire bin_same = (bin_fields == bin_q);

  // Frame entry
  a_start_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> fft_in_ready);

  a_frame_is_512_valid :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> pcm_frame_valid [* 512]);

  a_last_on_sample_511 :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> (!pcm_frame_last) [* 511] ##1 pcm_frame_last);

  a_no_first_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> (!pcm_frame_first) [* 511]);

  a_exponents_stable :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> exp_same [* 511]);

  a_no_valid_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcm_frame_valid && !pcm_frame_first |-> valid_q && !last_q);

  // Ready falls only when a frame is taken
  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_ready && !frame_start |=> fft_in_ready);

  // Output handshake
  a_bin_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_bin_valid && !mel_bin_ready |=> fft_bin_valid && bin_same);

  a_last_is_256 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_bin_valid |-> (fft_bin_last == (fft_bin_index == 9'd256)));

  // Bins leave in order 0..256
  logic [8:0] next_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (bin_fire) begin
      next_index <= fft_bin_last ? 9'd0 : fft_bin_index + 9'd1;
    end
  end

  a_bin_order :
  assert property (@(posedge clk) disable iff (!rst_n) fft_bin_valid |-> fft_bin_index == next_index);

  // Reorder memory
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(split_issue && split_write));

  // The read pointer stops one past bin 256, and at rest it is either fresh or there
  a_read_bin_range :
  assert property (@(posedge clk) disable iff (!rst_n) split_read_bin <= 9'd257);
  a_read_bin_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !split_reading |-> split_read_bin == 9'd0 || split_read_bin == 9'd257);

  c_bin_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) fft_bin_valid && !mel_bin_ready);

  c_frame_during_split :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && fft_bin_valid);

endmodule

bind tv_fft tv_fft_sva u_tv_fft_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .fft_in_ready   (fft_in_ready),
    .pcm_frame_valid(pcm_frame_valid),
    .pcm_frame_first(pcm_frame_first),
    .pcm_frame_last (pcm_frame_last),
    .pcm_frame_exp0 (pcm_frame_exp0),
    .pcm_frame_exp1 (pcm_frame_exp1),
    .fft_bin_valid  (fft_bin_valid),
    .mel_bin_ready  (mel_bin_ready),
    .fft_bin_index  (fft_bin_index),
    .fft_bin_last   (fft_bin_last),
    .fft_bin_re0    (fft_bin_re0),
    .fft_bin_im0    (fft_bin_im0),
    .fft_bin_re1    (fft_bin_re1),
    .fft_bin_im1    (fft_bin_im1),
    .fft_bin_exp0   (fft_bin_exp0),
    .fft_bin_exp1   (fft_bin_exp1),
    .split_issue    (u_split.issue),
    .split_write    (u_split.write_en),
    .split_reading  (u_split.reading),
    .split_read_bin (u_split.read_bin)
);
