# Reachability of a clean and a failed load completion within the dma depth
[options]
mode cover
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
