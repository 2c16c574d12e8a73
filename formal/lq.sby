[tasks]
complete
flush
cover_split covers
cover_grant covers
cover_miss covers

[options]
mode bmc
covers: mode cover
covers: vcd off
depth 12
complete: depth 9
cover_split: depth 15
cover_grant: depth 8
cover_miss: depth 8
timeout 2400

[engines]
complete: smtbmc bitwuzla
flush: smtbmc bitwuzla
cover_split: smtbmc bitwuzla
cover_grant: smtbmc boolector
cover_miss: smtbmc boolector

[script]
complete: read_slang -DFORMAL -DCHECK_COMPLETE --blackboxed-module csl_lq_redispatch --blackboxed-module csl_lq_snoop --top csl_lq_formal csl_pkg.sv csl_lq_pkg.sv csl_lq_pick.sv csl_lq_replay.sv csl_lq_order.sv csl_lq_snoop.sv csl_lq_complete.sv csl_lq_redispatch.sv csl_lq_entry.sv csl_lq_alloc.sv csl_lq_check.sv csl_lq.sv csl_lq_formal.sv
cover_split: read_slang -DFORMAL -DCHECK_COVER -DCOVER_SPLIT --blackboxed-module csl_lq_redispatch --blackboxed-module csl_lq_snoop --top csl_lq_formal csl_pkg.sv csl_lq_pkg.sv csl_lq_pick.sv csl_lq_replay.sv csl_lq_order.sv csl_lq_snoop.sv csl_lq_complete.sv csl_lq_redispatch.sv csl_lq_entry.sv csl_lq_alloc.sv csl_lq_check.sv csl_lq.sv csl_lq_formal.sv
cover_grant: read_slang -DFORMAL -DCHECK_COVER -DCOVER_GRANT --blackboxed-module csl_lq_redispatch --blackboxed-module csl_lq_snoop --top csl_lq_formal csl_pkg.sv csl_lq_pkg.sv csl_lq_pick.sv csl_lq_replay.sv csl_lq_order.sv csl_lq_snoop.sv csl_lq_complete.sv csl_lq_redispatch.sv csl_lq_entry.sv csl_lq_alloc.sv csl_lq_check.sv csl_lq.sv csl_lq_formal.sv
cover_miss: read_slang -DFORMAL -DCHECK_COVER -DCOVER_MISS --blackboxed-module csl_lq_redispatch --blackboxed-module csl_lq_snoop --top csl_lq_formal csl_pkg.sv csl_lq_pkg.sv csl_lq_pick.sv csl_lq_replay.sv csl_lq_order.sv csl_lq_snoop.sv csl_lq_complete.sv csl_lq_redispatch.sv csl_lq_entry.sv csl_lq_alloc.sv csl_lq_check.sv csl_lq.sv csl_lq_formal.sv
flush: read_slang -DFORMAL -DCHECK_FLUSH --blackboxed-module csl_lq_redispatch --blackboxed-module csl_lq_snoop --top csl_lq_formal csl_pkg.sv csl_lq_pkg.sv csl_lq_pick.sv csl_lq_replay.sv csl_lq_order.sv csl_lq_snoop.sv csl_lq_complete.sv csl_lq_redispatch.sv csl_lq_entry.sv csl_lq_alloc.sv csl_lq_check.sv csl_lq.sv csl_lq_formal.sv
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
