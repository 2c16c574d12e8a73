rtl/csl_dbank_arb.sv
dv/unit/arb/tb_arb.sv
