-f rtl/filelists/dhk_poly.f
+incdir+dv/formal
dv/formal/dhk_poly_miter.sv
--top-module dhk_poly_miter
