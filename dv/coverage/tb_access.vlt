`verilator_config

// The Python agents drive and read the flat signals of the testbench tops only
public_flat_rw -module "tb_hn" -var "*"
public_flat_rw -module "tb_memory" -var "*"
