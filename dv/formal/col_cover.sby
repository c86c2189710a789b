# Reachability of the tv_col cases within 10 cycles
[options]
mode cover
depth 10

[engines]
smtbmc yices

[script]
read_slang -I include tv_fifo.v tv_col.v tv_formal_track.sv tv_col_formal.sv --top tv_col_formal
prep -top tv_col_formal

[files]
../../rtl/include
../../rtl/common/tv_fifo.v
../../rtl/eng/tv_col.v
tv_col_formal.sv
tv_formal_track.sv
