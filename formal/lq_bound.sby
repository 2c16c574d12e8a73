[tasks]
bound

[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCHECK_REPLAY -DCHECK_BOUND --blackboxed-module csl_lq_redispatch --blackboxed-module csl_lq_snoop --top csl_lq_formal csl_pkg.sv csl_lq_pkg.sv csl_lq_pick.sv csl_lq_replay.sv csl_lq_order.sv csl_lq_snoop.sv csl_lq_complete.sv csl_lq_redispatch.sv csl_lq_entry.sv csl_lq_alloc.sv csl_lq_check.sv csl_lq.sv csl_lq_formal.sv
hierarchy -top csl_lq_formal
flatten
delete t:*csl_lq_redispatch*
delete t:*csl_lq_snoop*
setundef -anyseq -undriven
prep -top csl_lq_formal

[files]
../rtl/csl_pkg.sv
../rtl/csl_lq_pkg.sv
../rtl/csl_lq_pick.sv
../rtl/csl_lq_replay.sv
../rtl/csl_lq_order.sv
../rtl/csl_lq_snoop.sv
../rtl/csl_lq_complete.sv
../rtl/csl_lq_redispatch.sv
../rtl/csl_lq_entry.sv
../rtl/csl_lq_alloc.sv
../rtl/csl_lq_check.sv
../rtl/csl_lq.sv
csl_lq_formal.sv
