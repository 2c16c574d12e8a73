rtl/csl_pkg.sv
rtl/csl_ctl.sv
dv/unit/ctl/tb_ctl.sv
