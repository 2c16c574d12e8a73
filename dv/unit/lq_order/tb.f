rtl/csl_pkg.sv
rtl/csl_lq_order.sv
dv/unit/lq_order/tb_csl_lq_order.sv
