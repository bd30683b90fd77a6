-f rtl/filelists/dhk_xof.f
+incdir+dv/formal
dv/formal/dhk_xof_miter.sv
--top-module dhk_xof_miter
