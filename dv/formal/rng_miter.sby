[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_rng_pkg.sv dhk_trivium.sv dhk_rng_residue.sv dhk_rng_cbd.sv dhk_rng_consumer.sv dhk_rng.sv dhk_rng_miter.sv --top dhk_rng_miter
prep -top dhk_rng_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/rng/dhk_rng_pkg.sv
../../rtl/rng/dhk_trivium.sv
../../rtl/rng/dhk_rng_residue.sv
../../rtl/rng/dhk_rng_cbd.sv
../../rtl/rng/dhk_rng_consumer.sv
../../rtl/rng/dhk_rng.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_rng_miter.sv
