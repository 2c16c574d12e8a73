rtl/csl_dbank_arb.sv
dv/unit/arb_pair/tb_arb_pair.sv
