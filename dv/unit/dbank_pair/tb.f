+define+CSL_VARIANT_B
rtl/csl_pkg.sv
rtl/csl_ram_sp.sv
rtl/sim/fakeram7_64x256.sv
rtl/csl_dbank_pkg.sv
rtl/csl_dbank_arb.sv
rtl/csl_dbank_wb.sv
rtl/csl_dbank_array.sv
rtl/csl_stb1.sv
rtl/csl_dbank_slot.sv
rtl/csl_dbank.sv
dv/unit/dbank/csl_dbank_ref_pkg.sv
dv/unit/dbank_pair/csl_dbank_pair_tb.sv
