# Mutant 55 against the LQ probe search

[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top csl_lq_snoop_probe gate/csl_pkg.sv gate/csl_lq_pkg.sv gate/csl_lq_snoop.sv csl_lq_snoop_miter_pkg.sv csl_lq_snoop_probe.sv
rename csl_lq_snoop_probe csl_lq_snoop_gate
read_slang -DSYNTHESIS --blackboxed-module csl_lq_redispatch --top csl_lq_snoop_miter gold/csl_pkg.sv gold/csl_lq_pkg.sv gold/csl_lq_pick.sv gold/csl_lq_replay.sv gold/csl_lq_order.sv gold/csl_lq_snoop.sv gold/csl_lq_complete.sv gold/csl_lq_redispatch.sv gold/csl_lq_entry.sv gold/csl_lq_alloc.sv gold/csl_lq_check.sv gold/csl_lq.sv csl_lq_snoop_miter_pkg.sv csl_lq_snoop_miter.sv
hierarchy -top csl_lq_snoop_miter
flatten
delete t:*csl_lq_redispatch*
setundef -anyseq -undriven
prep -top csl_lq_snoop_miter

[files]
gold/csl_pkg.sv rtl/csl_pkg.sv
gold/csl_lq_pkg.sv rtl/csl_lq_pkg.sv
gold/csl_lq_pick.sv rtl/csl_lq_pick.sv
gold/csl_lq_replay.sv rtl/csl_lq_replay.sv
gold/csl_lq_order.sv rtl/csl_lq_order.sv
gold/csl_lq_snoop.sv rtl/csl_lq_snoop.sv
gold/csl_lq_complete.sv rtl/csl_lq_complete.sv
gold/csl_lq_redispatch.sv rtl/csl_lq_redispatch.sv
gold/csl_lq_entry.sv rtl/csl_lq_entry.sv
gold/csl_lq_alloc.sv rtl/csl_lq_alloc.sv
gold/csl_lq_check.sv rtl/csl_lq_check.sv
gold/csl_lq.sv rtl/csl_lq.sv
gate/csl_pkg.sv gate/rtl/csl_pkg.sv
gate/csl_lq_pkg.sv gate/rtl/csl_lq_pkg.sv
gate/csl_lq_snoop.sv gate/rtl/csl_lq_snoop.sv
dv/mutants/miter/csl_lq_snoop_miter_pkg.sv
dv/mutants/miter/csl_lq_snoop_probe.sv
dv/mutants/miter/csl_lq_snoop_miter.sv
