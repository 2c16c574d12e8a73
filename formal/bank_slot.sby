[tasks]
bound
cover

[options]
bound: mode prove
bound: depth 8
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
bound: read_slang -DFORMAL -DSYNTHESIS --top csl_bank_slot_formal csl_dbank_arb.sv csl_bank_slot_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCHECK_COVER --top csl_bank_slot_formal csl_dbank_arb.sv csl_bank_slot_formal.sv
prep -top csl_bank_slot_formal

[files]
../rtl/csl_dbank_arb.sv
csl_bank_slot_formal.sv
