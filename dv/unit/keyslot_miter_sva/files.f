-f rtl/filelists/dhk_keyslot.f
+incdir+dv/formal
dv/formal/dhk_keyslot_miter.sv
--top-module dhk_keyslot_miter
