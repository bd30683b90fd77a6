[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_keccak_pkg.sv dhk_hpc2_and.sv dhk_share_gate.sv dhk_unmask_bool.sv dhk_mkeccak_pkg.sv dhk_mkeccak_share.sv dhk_mkeccak.sv dhk_mkeccak_miter.sv --top dhk_mkeccak_miter
prep -top dhk_mkeccak_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/lib/dhk_keccak_pkg.sv
../../rtl/lib/dhk_hpc2_and.sv
../../rtl/lib/dhk_share_gate.sv
../../rtl/lib/dhk_unmask_bool.sv
../../rtl/mkeccak/dhk_mkeccak_pkg.sv
../../rtl/mkeccak/dhk_mkeccak_share.sv
../../rtl/mkeccak/dhk_mkeccak.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_mkeccak_miter.sv
