`verilator_config

public_flat_rw -module "tb_aj" -var "*"
