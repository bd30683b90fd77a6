[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv fakeregfile_64x64.sv dhk_mod_add.sv dhk_mod_sub.sv dhk_mod_mul.sv dhk_ram_1r1w.sv dhk_share_gate.sv dhk_unmask_arith.sv dhk_poly_pkg.sv dhk_poly_twiddle_pkg.sv dhk_poly_butterfly.sv dhk_poly_engine.sv dhk_poly_ctrl.sv dhk_poly.sv dhk_poly_miter.sv --top dhk_poly_miter
prep -top dhk_poly_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../dv/formal/stub/fakeregfile_64x64.sv
../../rtl/lib/dhk_mod_add.sv
../../rtl/lib/dhk_mod_sub.sv
../../rtl/lib/dhk_mod_mul.sv
../../rtl/lib/dhk_ram_1r1w.sv
../../rtl/lib/dhk_share_gate.sv
../../rtl/lib/dhk_unmask_arith.sv
../../rtl/poly/dhk_poly_pkg.sv
../../rtl/poly/dhk_poly_twiddle_pkg.sv
../../rtl/poly/dhk_poly_butterfly.sv
../../rtl/poly/dhk_poly_engine.sv
../../rtl/poly/dhk_poly_ctrl.sv
../../rtl/poly/dhk_poly.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_poly_miter.sv
