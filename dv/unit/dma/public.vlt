`verilator_config
// The test reads the buffer contents to look for secret words left behind.
public_flat_rd -module "fakeram_256x128" -var "mem"
