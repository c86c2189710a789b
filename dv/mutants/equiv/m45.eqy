# m45 against the unmutated tv_wdec_drop, both behind the same report order
[gold]
read_slang -I gold/include gold/eng/tv_wdec_drop.v dv/mutants/equiv/tv_wdec_drop_m45_env.v \
  --top tv_wdec_drop_m45_env

[gate]
read_slang -I rtl/include rtl/eng/tv_wdec_drop.v dv/mutants/equiv/tv_wdec_drop_m45_env.v \
  --top tv_wdec_drop_m45_env

# As for m36, both designs start from the state after a held reset and only
# the ports are matched, so PDR compares the outputs from reset onwards. We
# prove the drop stage alone, because PDR on the whole of tv_wdec did not
# finish in ten minutes. The wrapper holds the report order, which
# m45_order.sby proves on the whole of tv_wdec.
[script]
prep -top tv_wdec_drop_m45_env
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
rename -hide w:* x:* %d
rename -hide c:*

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
# Off, because with X-propagation a start from undefined values also passed
xprop off
