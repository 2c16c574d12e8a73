rtl/csl_pkg.sv
rtl/csl_lq_pkg.sv
rtl/csl_lq_pick.sv
rtl/csl_lq_replay.sv
rtl/csl_lq_order.sv
rtl/csl_lq_snoop.sv
rtl/csl_lq_complete.sv
rtl/csl_lq_redispatch.sv
rtl/csl_lq_entry.sv
rtl/csl_lq_alloc.sv
rtl/csl_lq_check.sv
rtl/csl_lq.sv
dv/unit/lq/csl_lq_ref.sv
dv/unit/lq/csl_lq_tb.sv
