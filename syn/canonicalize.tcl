# Process lowering for the flow's canonicalize step

# Case tables are lowered to logic, not ROMs. Read as ROMs, tv_hann_rom
# (512 x 17) and tv_fft_twiddle_rom512 (128 x 35) exceed the flow's 4,096-bit
# memory limit, which is meant for RAM arrays. The function is the same.
yosys proc -norom
