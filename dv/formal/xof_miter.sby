[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_keccak_pkg.sv dhk_xof_pkg.sv fakeregfile_64x64.sv dhk_ram_1r1w.sv dhk_xof.sv dhk_xof_miter.sv --top dhk_xof_miter
prep -top dhk_xof_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/lib/dhk_keccak_pkg.sv
../../dv/formal/stub/fakeregfile_64x64.sv
../../rtl/lib/dhk_ram_1r1w.sv
../../rtl/xof/dhk_xof_pkg.sv
../../rtl/xof/dhk_xof.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_xof_miter.sv
