`verilator_config
public_flat_rw -module "csl_lsu_tb" -var "*"
// Write-out stage signals that timing_tests.wb_credit_near_full reads
public_flat_rd -module "csl_stb2_out" -var "credit_ok"
public_flat_rd -module "csl_stb2_out" -var "out_ready"
public_flat_rd -module "csl_stb2_out" -var "out_targets"
