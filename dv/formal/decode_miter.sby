[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_lane_pkg.sv dhk_decode_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_decode.sv dhk_decode_miter.sv --top dhk_decode_miter
prep -top dhk_decode_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/pams/dhk_lane_pkg.sv
../../rtl/decode/dhk_decode_pkg.sv
../../rtl/lib/dhk_hpc2_and.sv
../../rtl/pams/dhk_lane_delay.sv
../../rtl/pams/dhk_lane_compare.sv
../../rtl/pams/dhk_lane_core.sv
../../rtl/decode/dhk_decode.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_decode_miter.sv
