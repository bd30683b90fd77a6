[tasks]
d4
d5
d10
d11
d1
decode

[options]
mode bmc
depth 36
timeout 900

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -D FORMAL -D SYNTHESIS -D LANE_FULL -D LANE_D=4 dhk_pkg.sv dhk_lane_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_lane_check.sv --top dhk_lane_check
d4: prep -top dhk_lane_check
d5: read_slang -D FORMAL -D SYNTHESIS -D LANE_FULL -D LANE_D=5 dhk_pkg.sv dhk_lane_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_lane_check.sv --top dhk_lane_check
d5: prep -top dhk_lane_check
d10: read_slang -D FORMAL -D SYNTHESIS -D LANE_FULL -D LANE_D=10 dhk_pkg.sv dhk_lane_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_lane_check.sv --top dhk_lane_check
d10: prep -top dhk_lane_check
d11: read_slang -D FORMAL -D SYNTHESIS -D LANE_FULL -D LANE_D=11 dhk_pkg.sv dhk_lane_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_lane_check.sv --top dhk_lane_check
d11: prep -top dhk_lane_check
d1: read_slang -D FORMAL -D SYNTHESIS -D LANE_FULL -D LANE_D=1 dhk_pkg.sv dhk_lane_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_lane_check.sv --top dhk_lane_check
d1: prep -top dhk_lane_check
decode: read_slang -D FORMAL -D SYNTHESIS -D LANE_FULL dhk_pkg.sv dhk_lane_pkg.sv dhk_decode_pkg.sv dhk_hpc2_and.sv dhk_lane_delay.sv dhk_lane_compare.sv dhk_lane_core.sv dhk_decode.sv dhk_decode_check.sv --top dhk_decode_check
decode: prep -top dhk_decode_check

[files]
../../../rtl/pkg/dhk_pkg.sv
../../../rtl/pams/dhk_lane_pkg.sv
../../../rtl/lib/dhk_hpc2_and.sv
../../../rtl/pams/dhk_lane_delay.sv
../../../rtl/pams/dhk_lane_compare.sv
../../../rtl/pams/dhk_lane_core.sv
../../../dv/formal/dhk_lane_check.sv
../../../rtl/decode/dhk_decode_pkg.sv
../../../rtl/decode/dhk_decode.sv
../../../dv/formal/dhk_decode_check.sv
