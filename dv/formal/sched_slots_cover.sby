# Reachability of the slot protection cases within 20 cycles
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -I include tv_fifo.v tv_reg_dispatch.v tv_sched_desc.v tv_sched_gru.v tv_sched_copy.v tv_sched_bind.v tv_sched_stream.v tv_sched_track.v tv_sched.v tv_sched_slots_formal.sv --top tv_sched_slots_formal
prep -top tv_sched_slots_formal

[files]
../../rtl/include
../../rtl/common/tv_fifo.v
../../rtl/ctrl/tv_reg_dispatch.v
../../rtl/eng/tv_sched_desc.v
../../rtl/eng/tv_sched_gru.v
../../rtl/eng/tv_sched_copy.v
../../rtl/eng/tv_sched_bind.v
../../rtl/eng/tv_sched_stream.v
../../rtl/eng/tv_sched_track.v
../../rtl/eng/tv_sched.v
tv_sched_slots_formal.sv
