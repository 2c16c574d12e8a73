+define+CSL_VARIANT_B
rtl/csl_pkg.sv
rtl/csl_ram_sp.sv
rtl/csl_agu.sv
rtl/csl_dtlb.sv
rtl/csl_dbank_pkg.sv
rtl/csl_dbank_arb.sv
rtl/csl_dbank_wb.sv
rtl/csl_dbank_array.sv
rtl/csl_stb1.sv
rtl/csl_dbank_slot.sv
rtl/csl_dbank.sv
rtl/csl_mshr.sv
rtl/csl_l2_port.sv
rtl/csl_drain.sv
rtl/csl_stb2_find.sv
rtl/csl_stb2_check.sv
rtl/csl_stb2_replay.sv
rtl/csl_stb2_complete.sv
rtl/csl_stb2_out.sv
rtl/csl_stb2_tail.sv
rtl/csl_stb2.sv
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
rtl/csl_amo_pkg.sv
rtl/csl_amo_queue.sv
rtl/csl_amo.sv
rtl/csl_ctl.sv
rtl/csl_pred_bank.sv
rtl/csl_pred_nfs.sv
rtl/csl_pred_ssp.sv
rtl/csl_pred.sv
rtl/csl_lsu.sv
