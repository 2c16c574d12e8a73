[tasks]
forward

[options]
mode bmc
depth 7
timeout 2400

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top csl_stb1_formal csl_pkg.sv csl_stb1.sv csl_stb1_formal.sv
prep -top csl_stb1_formal

[files]
../rtl/csl_pkg.sv
../rtl/csl_stb1.sv
csl_stb1_formal.sv
