rtl/csl_pkg.sv
rtl/csl_l2_port.sv
dv/unit/l2_port/tb_csl_l2_port.sv
