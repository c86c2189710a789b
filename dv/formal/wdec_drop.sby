[options]
mode prove
depth 6

# Bitwuzla, because yices needs several minutes for the induction over
# four records
[engines]
smtbmc bitwuzla

[script]
read_slang -I include tv_wdec_drop.v tv_wdec_drop_formal.sv --top tv_wdec_drop_formal
prep -top tv_wdec_drop_formal

[files]
../../rtl/include
../../rtl/eng/tv_wdec_drop.v
tv_wdec_drop_formal.sv
