# m45 against the unmutated tv_wdec_drop, both behind the same record rules
[gold]
read_slang -I gold/include gold/eng/tv_wdec_drop.v dv/mutants/equiv/tv_wdec_drop_m45_env.v \
  --top tv_wdec_drop_m45_env

[gate]
read_slang -I rtl/include rtl/eng/tv_wdec_drop.v dv/mutants/equiv/tv_wdec_drop_m45_env.v \
  --top tv_wdec_drop_m45_env

# As for m36, both designs start from the state after a held reset and only
# the ports are matched, so PDR compares the outputs from reset onwards. We
# prove the drop stage alone, because PDR on the whole of tv_wdec did not
# finish in ten minutes. The wrapper holds the record rules of tv_wdec.
# m45_order.sby proves on the whole of tv_wdec that records come with room
# and that a dead pass's record follows a first pass's record, and
# tv_wdec_drop_sva asserts in every simulation that no head step comes
# without a record.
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
