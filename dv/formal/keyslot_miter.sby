[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_mod_add.sv dhk_mod_sub.sv dhk_ref_arith.sv dhk_share_gate.sv dhk_unmask_bool.sv dhk_ram_1p.sv fakeram7_256x32.sv fakeram7_2048x39.sv dhk_keyslot_pkg.sv dhk_keyslot_ref_bool.sv dhk_keyslot_secret.sv dhk_keyslot_public.sv dhk_keyslot_z.sv dhk_keyslot_key.sv dhk_keyslot.sv dhk_keyslot_miter.sv --top dhk_keyslot_miter
prep -top dhk_keyslot_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/lib/dhk_mod_add.sv
../../rtl/lib/dhk_mod_sub.sv
../../rtl/lib/dhk_ref_arith.sv
../../rtl/lib/dhk_share_gate.sv
../../rtl/lib/dhk_unmask_bool.sv
../../rtl/lib/dhk_ram_1p.sv
../../dv/formal/stub/fakeram7_256x32.sv
../../dv/formal/stub/fakeram7_2048x39.sv
../../rtl/keyslot/dhk_keyslot_pkg.sv
../../rtl/keyslot/dhk_keyslot_ref_bool.sv
../../rtl/keyslot/dhk_keyslot_secret.sv
../../rtl/keyslot/dhk_keyslot_public.sv
../../rtl/keyslot/dhk_keyslot_z.sv
../../rtl/keyslot/dhk_keyslot_key.sv
../../rtl/keyslot/dhk_keyslot.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_keyslot_miter.sv
