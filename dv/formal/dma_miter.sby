[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv fakeram_256x128.sv dhk_ram_1p.sv dhk_dma_pkg.sv dhk_dma_fifo.sv dhk_dma_burst.sv dhk_dma_unpack.sv dhk_dma_pack.sv dhk_dma.sv dhk_dma_miter.sv --top dhk_dma_miter
prep -top dhk_dma_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../dv/formal/stub/fakeram_256x128.sv
../../rtl/lib/dhk_ram_1p.sv
../../rtl/dma/dhk_dma_pkg.sv
../../rtl/dma/dhk_dma_fifo.sv
../../rtl/dma/dhk_dma_burst.sv
../../rtl/dma/dhk_dma_unpack.sv
../../rtl/dma/dhk_dma_pack.sv
../../rtl/dma/dhk_dma.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_dma_miter.sv
