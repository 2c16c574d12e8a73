rtl/csl_pkg.sv
rtl/csl_drain.sv
dv/unit/drain/tb_csl_drain.sv
