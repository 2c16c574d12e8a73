rtl/csl_pkg.sv
rtl/csl_mshr.sv
dv/unit/mshr/tb_csl_mshr.sv
