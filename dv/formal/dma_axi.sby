[tasks]
bmc
cover
wipe

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 24
wipe: mode prove
wipe: depth 3
bmc: timeout 1200
cover: timeout 900
wipe: timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv fakeram_256x128.sv dhk_ram_1p.sv dhk_dma_pkg.sv dhk_dma_fifo.sv dhk_dma_burst.sv dhk_dma_unpack.sv dhk_dma_pack.sv dhk_dma.sv dhk_dma_check.sv --top dhk_dma_check
prep -top dhk_dma_check
bmc: chformal -assert -remove c:a_read_track c:a_write_track c:a_ring_track c:a_job_track
bmc: cutpoint w:u_dut.wipe_active_r w:u_dut.secret_high_r
bmc: chformal -assert -remove c:a_wipe_*
cover: cutpoint w:u_dut.wipe_active_r w:u_dut.secret_high_r
cover: chformal -assert -remove c:a_wipe_*
wipe: chformal -assume -remove c:m_wipe_in_abort
wipe: chformal -assert -remove c:a_* c:a_wipe_* %d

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
../../dv/formal/dhk_dma_check.sv
