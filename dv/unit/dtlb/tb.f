rtl/csl_pkg.sv
rtl/csl_dtlb.sv
dv/unit/dtlb/tb_csl_dtlb.sv
