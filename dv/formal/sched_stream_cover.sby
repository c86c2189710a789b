# Reachability of the stream state cases within 24 cycles
[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -I include tv_sched_stream.v tv_sched_stream_formal.sv --top tv_sched_stream_formal
prep -top tv_sched_stream_formal

[files]
../../rtl/include
../../rtl/eng/tv_sched_stream.v
tv_sched_stream_formal.sv
