`verilator_config
public_flat_rw -module "csl_lsu_tb" -var "*"
