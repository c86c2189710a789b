# m36 against the unmutated tv_sched_bind
[gold]
read_slang -I gold/include gold/eng/tv_sched_bind.v --top tv_sched_bind

[gate]
read_slang -I rtl/include rtl/eng/tv_sched_bind.v --top tv_sched_bind

# The mutant only changes a reset value, so both designs must start from
# reset. sim holds reset past the cycle it simulates and writes that state as
# every register's initial value (with one cycle of reset, some registers load
# undefined inputs instead). Only the ports keep their names, so every register
# lies in one partition and PDR compares the outputs from reset onwards.
[script]
prep -top tv_sched_bind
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
