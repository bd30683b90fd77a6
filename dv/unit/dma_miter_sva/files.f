-f rtl/filelists/dhk_dma.f
+incdir+dv/formal
dv/formal/dhk_dma_miter.sv
--top-module dhk_dma_miter
