`verilator_config
// Each waiver names the file and the reason.
// The shared package holds constants for every unit, so each single-unit build leaves most unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dhk_pkg.sv"
// The sequencer imports each unit package for its command type and leaves the unit's internal constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dma/dhk_dma_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/host/dhk_host_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/keyslot/dhk_keyslot_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mkeccak/dhk_mkeccak_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/poly/dhk_poly_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/xof/dhk_xof_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rng/dhk_rng_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cbd/dhk_cbd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pams/dhk_pams_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pams/dhk_lane_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/decode/dhk_decode_pkg.sv"
// The glue timing of dhk_top is kept here for the microcode generator, and only the dhk_top build asserts it.
lint_off -rule UNUSEDPARAM -file "*rtl/seq/dhk_seq_pkg.sv"
