`verilator_config
// Chunk buses of the two residue samplers and the SampleNTT candidates, forced by top_entropy_errors.
forceable -module "dhk_rng" -var "stream_chunks"
forceable -module "dhk_rng" -var "stream_cbd_chunks"
forceable -module "dhk_xof" -var "cand_r"
// Lane valid into dhk_cbd, coefficient valid into dhk_dma and the allocation of dhk_rng, forced
// by top_unit_faults.
forceable -module "dhk_cbd" -var "i_lane_valid"
forceable -module "dhk_dma" -var "i_coef_valid"
forceable -module "dhk_rng" -var "i_alloc"
// The OR of the unit faults into dhk_seq, raised for one cycle by top_kfault.
forceable -module "dhk_seq" -var "i_unit_fault"
