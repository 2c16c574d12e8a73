[tasks]
rvwmo_line
rvwmo_fence
tso
cover
progress
progress_line

[options]
mode bmc
cover: mode cover
depth 8
progress: depth 16
progress_line: depth 12
timeout 3600

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
rvwmo_line: read_slang -DFORMAL -G Tso=0 -G SameLine=1 --top csl_drain_formal csl_pkg.sv csl_drain.sv csl_switch_env.sv csl_drain_formal.sv
cover: read_slang -DFORMAL -DCHECK_COVER -G Tso=0 -G SameLine=1 --top csl_drain_formal csl_pkg.sv csl_drain.sv csl_switch_env.sv csl_drain_formal.sv
rvwmo_fence: read_slang -DFORMAL -G Tso=0 -G SameLine=0 --top csl_drain_formal csl_pkg.sv csl_drain.sv csl_switch_env.sv csl_drain_formal.sv
tso: read_slang -DFORMAL -G Tso=1 -G SameLine=0 --top csl_drain_formal csl_pkg.sv csl_drain.sv csl_switch_env.sv csl_drain_formal.sv
progress: read_slang -DFORMAL -DCHECK_PROGRESS -G Tso=0 -G SameLine=0 -G LineBits=2 --top csl_drain_formal csl_pkg.sv csl_drain.sv csl_switch_env.sv csl_drain_formal.sv
progress_line: read_slang -DFORMAL -DCHECK_PROGRESS -G Tso=0 -G SameLine=0 -G LineBits=3 -G SplitInLine=1 --top csl_drain_formal csl_pkg.sv csl_drain.sv csl_switch_env.sv csl_drain_formal.sv
prep -top csl_drain_formal

[files]
../rtl/csl_pkg.sv
../rtl/csl_drain.sv
csl_switch_env.sv
csl_drain_formal.sv
