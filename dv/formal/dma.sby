# Bounded proof: 18 cycles hold a reset and one smallest load (9 beats) to its
# completion, clean or failed, which dma_cover shows
[options]
mode bmc
depth 18

[engines]
smtbmc yices

[script]
read_slang -I include tv_ram_sp_stub.v tv_dma_crc64_stub.v tv_dma_issue.v tv_dma_slots.v tv_dma.v tv_dma_formal.sv --top tv_dma_formal
prep -top tv_dma_formal

[files]
../../rtl/include
tv_ram_sp_stub.v
tv_dma_crc64_stub.v
../../rtl/ctrl/tv_dma_issue.v
../../rtl/ctrl/tv_dma_slots.v
../../rtl/ctrl/tv_dma.v
tv_dma_formal.sv
