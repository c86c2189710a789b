# m56 against the unmutated tv_wdec
[gold]
read_slang -I gold/include gold/eng/tv_wdec.v gold/eng/tv_wdec_csd.v gold/eng/tv_wdec_decode.v \
  gold/eng/tv_wdec_dense.v gold/eng/tv_wdec_dense8.v gold/eng/tv_wdec_digit.v \
  gold/eng/tv_wdec_drop.v gold/eng/tv_wdec_fetch.v gold/eng/tv_wdec_find.v \
  gold/eng/tv_wdec_radix.v gold/eng/tv_wdec_recode8.v gold/eng/tv_wdec_steps.v \
  gold/eng/tv_wdec_walk.v gold/common/tv_fifo.v gold/common/tv_fifo_2w.v \
  gold/common/tv_ram_1r1w.v gold/common/tv_ram_1r1w_array.v --top tv_wdec

[gate]
read_slang -I rtl/include rtl/eng/tv_wdec.v rtl/eng/tv_wdec_csd.v rtl/eng/tv_wdec_decode.v \
  rtl/eng/tv_wdec_dense.v rtl/eng/tv_wdec_dense8.v rtl/eng/tv_wdec_digit.v \
  rtl/eng/tv_wdec_drop.v rtl/eng/tv_wdec_fetch.v rtl/eng/tv_wdec_find.v \
  rtl/eng/tv_wdec_radix.v rtl/eng/tv_wdec_recode8.v rtl/eng/tv_wdec_steps.v \
  rtl/eng/tv_wdec_walk.v rtl/common/tv_fifo.v rtl/common/tv_fifo_2w.v \
  rtl/common/tv_ram_1r1w.v rtl/common/tv_ram_1r1w_array.v --top tv_wdec

# As for m52, registers keep their names and X-propagation is on, because the
# FIFOs and slot windows of tv_wdec are not reset. next_w8 and next_valid are
# hidden, so every partition that reads next_w8 also holds next_valid, and the
# restart inputs of the dense stages keep their names to cut the other stages
# off from them.
#
# The run-length decoder and the step queue are the same modules in both
# designs. One of the decoder's digit partitions did not finish in 12
# minutes, and the queue's banks would add a partition per entry, so we cut
# both out: their inputs become outputs that must match, and their outputs
# become inputs shared by both designs. Equal inputs from an equal state
# give equal outputs, so the cut loses nothing for a fault outside them.
[script]
prep -top tv_wdec
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
expose w:u_decode.restart w:u_decode.start_ptr w:u_decode.next_end_ptr \
  w:u_decode.next_no_bytes w:u_decode.next_taps w:u_decode.next_in_ch \
  w:u_decode.next_out_ch w:u_decode.next_depthwise w:u_decode.active \
  w:u_decode.win_word0 w:u_decode.win_word1 w:u_decode.win_valid0 \
  w:u_decode.win_valid1 w:u_decode.win_last0 w:u_decode.win_last1 w:u_steps.take
expose -cut w:u_decode.pass_end w:u_decode.pass_err w:u_decode.idle w:u_decode.win_pop \
  w:u_steps.head0_valid w:u_steps.head0_data w:u_steps.head1_valid w:u_steps.head1_data \
  w:u_steps.level
opt_clean
rename -hide w:* x:* %d t:*dff* %x:+[Q] t:*dff* %d %d w:u_dense.restart %d w:u_dense8.restart %d w:u_dense8.queued %d
rename -hide w:next_w8 w:next_valid
rename -hide c:*

[partition *]
merge wdec_*
merge u_decode.*
merge u_steps.*

[strategy pdr]
use sby
engine abc pdr
