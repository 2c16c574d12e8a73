+define+CSL_VARIANT_B
rtl/csl_pkg.sv
rtl/csl_amo_pkg.sv
rtl/csl_amo_queue.sv
rtl/csl_amo.sv
dv/unit/amo/tb_amo_model.sv
dv/unit/amo/tb_csl_amo.sv
