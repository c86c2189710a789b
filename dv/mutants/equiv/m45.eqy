# m45 against the unmutated tv_wdec_drop, both behind the same record rules
[gold]
read_slang -I gold/include gold/eng/tv_wdec_drop.v dv/mutants/equiv/tv_wdec_drop_m45_env.v \
  --top tv_wdec_drop_m45_env

[gate]
read_slang -I rtl/include rtl/eng/tv_wdec_drop.v dv/mutants/equiv/tv_wdec_drop_m45_env.v \
  --top tv_wdec_drop_m45_env

# Both designs start from the state after a held reset. We prove the drop
# stage alone, because PDR on the whole of tv_wdec did not finish in ten
# minutes. The wrapper holds the record rules of tv_wdec. m45_order.sby
# proves on the whole of tv_wdec that records come with room and that a dead
# pass's record follows a first pass's record, and tv_wdec_drop_sva asserts
# in every simulation that no head step comes without a record.
#
# With all registers in one partition, PDR did not finish in 30 minutes on
# four records, because the record masks and the stage's data registers
# are state of both designs. So every register keeps its name and is a
# partition of its own, except layer_placed and what the argument needs
# beside it: the records' first and skip flags, head and count, and the
# wrapper's first_pushed. Those are hidden, so they stay state inside every
# partition that reads them. The partitions of report and the record
# outputs are merged, so the record rules in the wrapper see the stage's own
# report and record room. X-propagation is on, as for m56, so the record
# masks, which are not reset, are compared only once written. ABC's scorr
# merges the hidden registers that both designs share before PDR.
[script]
prep -top tv_wdec_drop_m45_env
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
rename -hide w:* x:* %d t:*dff* %x:+[Q] t:*dff* %d %d
rename -hide w:u_tv_wdec_drop.layer_placed w:u_tv_wdec_drop.rec_first w:u_tv_wdec_drop.rec_skip \
  w:u_tv_wdec_drop.rec_head w:u_tv_wdec_drop.rec_count w:first_pushed
rename -hide c:*

[partition *]
merge re*

[strategy pdr]
use sby
engine abc scorr; pdr
