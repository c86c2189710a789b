# The report order behind the m45 proof, on the whole of tv_wdec
[options]
mode prove

[engines]
abc pdr

# The cut signals become free inputs, which can only add behaviour. The
# assertion still holds, because passes start, end and report in order
# whatever the stream's bytes, the mask and the slot timing say.
[script]
read_slang -I . tv_wdec.v tv_wdec_csd.v tv_wdec_decode.v tv_wdec_dense.v tv_wdec_dense8.v \
  tv_wdec_digit.v tv_wdec_drop.v tv_wdec_fetch.v tv_wdec_find.v tv_wdec_radix.v \
  tv_wdec_recode8.v tv_wdec_walk.v tv_fifo.v tv_fifo_2w.v \
  tv_wdec_m45_env.v tv_wdec_drop_order.sv --top tv_wdec_m45_env
prep -top tv_wdec_m45_env
flatten
memory_map
opt_clean
expose -input w:u_tv_wdec.entry w:u_tv_wdec.u_fetch.fifo_pop_data
expose -input w:u_tv_wdec.u_fetch.win_word0 w:u_tv_wdec.u_fetch.win_word1
expose -input w:u_tv_wdec.u_fetch.head_data0 w:u_tv_wdec.u_fetch.head_data1
expose -input w:u_tv_wdec.u_decode.first_stop w:u_tv_wdec.u_decode.second_stop
expose -input w:u_tv_wdec.u_decode.oc_pair w:u_tv_wdec.accept_low_found
expose -input w:u_tv_wdec.head_ready w:u_tv_wdec.win_valid0 w:u_tv_wdec.win_valid1
expose -input w:u_tv_wdec.win_last0 w:u_tv_wdec.win_last1
opt_clean
async2sync
chformal -lower
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[files]
rtl/include/tv_defs.vh
rtl/include/tv_wdec_defs.vh
rtl/eng/tv_wdec.v
rtl/eng/tv_wdec_csd.v
rtl/eng/tv_wdec_decode.v
rtl/eng/tv_wdec_dense.v
rtl/eng/tv_wdec_dense8.v
rtl/eng/tv_wdec_digit.v
rtl/eng/tv_wdec_drop.v
rtl/eng/tv_wdec_fetch.v
rtl/eng/tv_wdec_find.v
rtl/eng/tv_wdec_radix.v
rtl/eng/tv_wdec_recode8.v
rtl/eng/tv_wdec_walk.v
rtl/common/tv_fifo.v
rtl/common/tv_fifo_2w.v
dv/mutants/equiv/tv_wdec_m45_env.v
dv/mutants/equiv/tv_wdec_drop_order.sv
