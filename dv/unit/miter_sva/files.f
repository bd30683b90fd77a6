rtl/pkg/dhk_pkg.sv
rtl/lib/dhk_keccak_pkg.sv
rtl/pams/dhk_lane_pkg.sv
rtl/cbd/dhk_cbd_pkg.sv
rtl/mkeccak/dhk_mkeccak_pkg.sv
rtl/decode/dhk_decode_pkg.sv
rtl/pams/dhk_pams_pkg.sv
rtl/lib/dhk_mod_add.sv
rtl/lib/dhk_mod_sub.sv
rtl/lib/dhk_mod_mul.sv
rtl/lib/dhk_hpc2_and.sv
rtl/lib/dhk_mul_arith.sv
rtl/lib/dhk_share_gate.sv
rtl/lib/dhk_unmask_bool.sv
rtl/cbd/dhk_cbd_b2a.sv
rtl/cbd/dhk_cbd.sv
rtl/mkeccak/dhk_mkeccak_share.sv
rtl/mkeccak/dhk_mkeccak.sv
rtl/pams/dhk_lane_delay.sv
rtl/pams/dhk_lane_compare.sv
rtl/pams/dhk_lane_core.sv
rtl/decode/dhk_decode.sv
rtl/pams/dhk_pams.sv
+incdir+dv/formal
dv/formal/dhk_cbd_miter.sv
dv/formal/dhk_mkeccak_miter.sv
dv/formal/dhk_decode_miter.sv
dv/formal/dhk_pams_miter.sv
dv/unit/miter_sva/tb_miter_sva.sv
--top-module tb_miter_sva
