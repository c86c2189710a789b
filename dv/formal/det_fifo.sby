[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I include tv_det_fifo.v tv_formal_track.sv tv_det_fifo_formal.sv --top tv_det_fifo_formal
prep -top tv_det_fifo_formal

[files]
../../rtl/include
../../rtl/eng/tv_det_fifo.v
tv_det_fifo_formal.sv
tv_formal_track.sv
