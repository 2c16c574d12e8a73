+define+CSL_VARIANT_B
rtl/csl_pkg.sv
rtl/csl_ram_sp.sv
rtl/csl_agu.sv
rtl/csl_dtlb.sv
rtl/csl_dbank.sv
rtl/csl_mshr.sv
rtl/csl_l2_port.sv
rtl/csl_drain.sv
rtl/csl_stb2.sv
rtl/csl_lq.sv
rtl/csl_ctl.sv
rtl/csl_lsu.sv
