`verilator_config
// The test reads the buffer words and the output of the RAM to look for secret words left behind.
public_flat_rd -module "fakeram_256x128" -var "mem"
public_flat_rd -module "fakeram_256x128" -var "rd_out"
public_flat_rd -module "dhk_ram_1p" -var "held_r"
