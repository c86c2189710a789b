[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I include tv_fifo.v tv_formal_track.sv tv_fifo_formal.sv --top tv_fifo_formal
prep -top tv_fifo_formal

[files]
../../rtl/include
../../rtl/common/tv_fifo.v
tv_fifo_formal.sv
tv_formal_track.sv
