-f rtl/filelists/dhk_dma.f
--top-module dhk_dma
dv/unit/dma/public.vlt
