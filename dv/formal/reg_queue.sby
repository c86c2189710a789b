[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I include tv_fifo.v tv_reg_dispatch.v tv_formal_track.sv tv_reg_queue_formal.sv --top tv_reg_queue_formal
prep -top tv_reg_queue_formal

[files]
../../rtl/include
../../rtl/common/tv_fifo.v
../../rtl/ctrl/tv_reg_dispatch.v
tv_reg_queue_formal.sv
tv_formal_track.sv
