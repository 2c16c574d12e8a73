[tasks]
data
fresh
cover

[options]
data: mode bmc
data: depth 11
fresh: mode bmc
fresh: depth 10
cover: mode cover
cover: depth 12
timeout 2400

[engines]
smtbmc yices

[script]
data: read_slang -DFORMAL -DSYNTHESIS -DARRAY_FREE --blackboxed-module csl_dbank_array --blackboxed-module csl_dbank_wb --top csl_bank_load_formal csl_pkg.sv fakeram7_64x256.sv csl_ram_sp.sv csl_dbank_pkg.sv csl_dbank_arb.sv csl_dbank_array.sv csl_dbank_wb.sv csl_stb1.sv csl_dbank_slot.sv csl_dbank.sv csl_bank_load_formal.sv
fresh: read_slang -DFORMAL -DSYNTHESIS -DCHECK_FRESH --top csl_bank_load_formal csl_pkg.sv fakeram7_64x256.sv csl_ram_sp.sv csl_dbank_pkg.sv csl_dbank_arb.sv csl_dbank_array.sv csl_dbank_wb.sv csl_stb1.sv csl_dbank_slot.sv csl_dbank.sv csl_bank_load_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCHECK_COVER --top csl_bank_load_formal csl_pkg.sv fakeram7_64x256.sv csl_ram_sp.sv csl_dbank_pkg.sv csl_dbank_arb.sv csl_dbank_array.sv csl_dbank_wb.sv csl_stb1.sv csl_dbank_slot.sv csl_dbank.sv csl_bank_load_formal.sv
hierarchy -top csl_bank_load_formal
data: flatten
data: delete t:*csl_dbank_array* t:*csl_dbank_wb*
data: setundef -anyseq -undriven
prep -top csl_bank_load_formal

[files]
../rtl/csl_pkg.sv
fakeram7_64x256.sv
../rtl/csl_ram_sp.sv
../rtl/csl_dbank_pkg.sv
../rtl/csl_dbank_arb.sv
../rtl/csl_dbank_array.sv
../rtl/csl_dbank_wb.sv
../rtl/csl_stb1.sv
../rtl/csl_dbank_slot.sv
../rtl/csl_dbank.sv
csl_bank_load_formal.sv
