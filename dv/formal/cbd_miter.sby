[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_mod_add.sv dhk_mod_sub.sv dhk_mod_mul.sv dhk_hpc2_and.sv dhk_mul_arith.sv dhk_cbd_pkg.sv dhk_cbd_b2a.sv dhk_cbd.sv dhk_cbd_miter.sv --top dhk_cbd_miter
prep -top dhk_cbd_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/lib/dhk_mod_add.sv
../../rtl/lib/dhk_mod_sub.sv
../../rtl/lib/dhk_mod_mul.sv
../../rtl/lib/dhk_hpc2_and.sv
../../rtl/lib/dhk_mul_arith.sv
../../rtl/cbd/dhk_cbd_pkg.sv
../../rtl/cbd/dhk_cbd_b2a.sv
../../rtl/cbd/dhk_cbd.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_cbd_miter.sv
