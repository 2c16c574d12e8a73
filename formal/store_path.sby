[tasks]
line
order
stream
cover

[options]
mode bmc
cover: mode cover
depth 13
stream: depth 16
cover: depth 16
cover: vcd off
timeout 3600

[engines]
line: smtbmc bitwuzla
order: smtbmc bitwuzla
stream: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
line: read_slang -DFORMAL -G ResetTso=0 -G SameLine=1 --blackboxed-module csl_stb2_check --top csl_store_path_formal csl_pkg.sv csl_stb2_find.sv csl_stb2_replay.sv csl_stb2_check.sv csl_stb2_tail.sv csl_stb2_complete.sv csl_stb2_out.sv csl_stb2.sv csl_drain.sv csl_l2_port.sv csl_switch_env.sv csl_store_path_formal.sv
order: read_slang -DFORMAL -G ResetTso=1 -G SameLine=0 --blackboxed-module csl_stb2_check --top csl_store_path_formal csl_pkg.sv csl_stb2_find.sv csl_stb2_replay.sv csl_stb2_check.sv csl_stb2_tail.sv csl_stb2_complete.sv csl_stb2_out.sv csl_stb2.sv csl_drain.sv csl_l2_port.sv csl_switch_env.sv csl_store_path_formal.sv
stream: read_slang -DFORMAL -G ResetTso=0 -G SameLine=0 -G Stream=1 --blackboxed-module csl_stb2_check --top csl_store_path_formal csl_pkg.sv csl_stb2_find.sv csl_stb2_replay.sv csl_stb2_check.sv csl_stb2_tail.sv csl_stb2_complete.sv csl_stb2_out.sv csl_stb2.sv csl_drain.sv csl_l2_port.sv csl_switch_env.sv csl_store_path_formal.sv
cover: read_slang -DFORMAL -DCHECK_COVER -G ResetTso=0 -G SameLine=0 -G Stream=1 --blackboxed-module csl_stb2_check --top csl_store_path_formal csl_pkg.sv csl_stb2_find.sv csl_stb2_replay.sv csl_stb2_check.sv csl_stb2_tail.sv csl_stb2_complete.sv csl_stb2_out.sv csl_stb2.sv csl_drain.sv csl_l2_port.sv csl_switch_env.sv csl_store_path_formal.sv
hierarchy -top csl_store_path_formal
flatten
delete t:*csl_stb2_check*
setundef -anyseq -undriven
prep -top csl_store_path_formal

[files]
../rtl/csl_pkg.sv
../rtl/csl_stb2_find.sv
../rtl/csl_stb2_replay.sv
../rtl/csl_stb2_check.sv
../rtl/csl_stb2_tail.sv
../rtl/csl_stb2_complete.sv
../rtl/csl_stb2_out.sv
../rtl/csl_stb2.sv
../rtl/csl_drain.sv
../rtl/csl_l2_port.sv
csl_switch_env.sv
csl_store_path_formal.sv
