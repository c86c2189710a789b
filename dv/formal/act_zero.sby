[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I include tv_ram_sp_keep_stub.v tv_act.v tv_act_zero_formal.sv --top tv_act_zero_formal
prep -top tv_act_zero_formal

[files]
../../rtl/include
../../rtl/eng/tv_act.v
tv_ram_sp_keep_stub.v
tv_act_zero_formal.sv
