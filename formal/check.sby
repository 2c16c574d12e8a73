[tasks]
bytes

[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top csl_check_formal csl_pkg.sv csl_stb2_check.sv csl_check_formal.sv
prep -top csl_check_formal

[files]
../rtl/csl_pkg.sv
../rtl/csl_stb2_check.sv
csl_check_formal.sv
