# The record order behind the m45 proof, on the whole of tv_wdec
[options]
mode prove

[engines]
abc pdr

# The cut signals become free inputs, which can only add behaviour. The
# assertions still hold, because a restart needs a free record, and a
# dead pass is never its layer's first, so its record follows the record of
# the first pass that opened its layer after reset, whatever the stream's
# bytes, the mask, the queue and the slot timing say.
[script]
read_slang -I . tv_wdec.v tv_wdec_csd.v tv_wdec_decode.v tv_wdec_dense.v tv_wdec_dense8.v \
  tv_wdec_digit.v tv_wdec_drop.v tv_wdec_fetch.v tv_wdec_find.v tv_wdec_radix.v \
  tv_wdec_recode8.v tv_wdec_steps.v tv_wdec_walk.v tv_fifo.v tv_fifo_2w.v tv_ram_1r1w.v \
  tv_ram_1r1w_array.v tv_wdec_m45_env.v tv_wdec_drop_order.sv --top tv_wdec_m45_env
prep -top tv_wdec_m45_env
flatten
expose -input w:u_tv_wdec.head_ready w:u_tv_wdec.cur_free w:u_tv_wdec.quiet
expose -input w:u_tv_wdec.record_room
opt_clean
memory_map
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
rtl/eng/tv_wdec_steps.v
rtl/eng/tv_wdec_walk.v
rtl/common/tv_fifo.v
rtl/common/tv_fifo_2w.v
rtl/common/tv_ram_1r1w.v
rtl/common/tv_ram_1r1w_array.v
dv/mutants/equiv/tv_wdec_m45_env.v
dv/mutants/equiv/tv_wdec_drop_order.sv
