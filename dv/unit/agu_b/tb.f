+define+CSL_VARIANT_B
rtl/csl_pkg.sv
rtl/csl_agu.sv
dv/unit/agu/tb_csl_agu.sv
