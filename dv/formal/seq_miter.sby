[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS dhk_pkg.sv dhk_host_pkg.sv dhk_dma_pkg.sv dhk_poly_pkg.sv dhk_mkeccak_pkg.sv dhk_xof_pkg.sv dhk_keyslot_pkg.sv dhk_rng_pkg.sv dhk_cbd_pkg.sv dhk_lane_pkg.sv dhk_pams_pkg.sv dhk_decode_pkg.sv dhk_seq_pkg.sv dhk_seq_rom_pkg.sv dhk_seq_draw.sv dhk_seq.sv dhk_seq_miter.sv --top dhk_seq_miter
prep -top dhk_seq_miter

[files]
../../rtl/pkg/dhk_pkg.sv
../../rtl/host/dhk_host_pkg.sv
../../rtl/dma/dhk_dma_pkg.sv
../../rtl/poly/dhk_poly_pkg.sv
../../rtl/mkeccak/dhk_mkeccak_pkg.sv
../../rtl/xof/dhk_xof_pkg.sv
../../rtl/keyslot/dhk_keyslot_pkg.sv
../../rtl/rng/dhk_rng_pkg.sv
../../rtl/cbd/dhk_cbd_pkg.sv
../../rtl/pams/dhk_lane_pkg.sv
../../rtl/pams/dhk_pams_pkg.sv
../../rtl/decode/dhk_decode_pkg.sv
../../rtl/seq/dhk_seq_pkg.sv
../../rtl/seq/dhk_seq_rom_pkg.sv
../../rtl/seq/dhk_seq_draw.sv
../../rtl/seq/dhk_seq.sv
../../dv/formal/dhk_miter_rules.svh
../../dv/formal/dhk_seq_miter.sv
