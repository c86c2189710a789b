# Reachability of the zero flag cases within 8 cycles
[options]
mode cover
depth 8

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
