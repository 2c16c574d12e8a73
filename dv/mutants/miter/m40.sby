# Mutant 40 against the drain

[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top csl_drain_probe gold/csl_pkg.sv gold/csl_drain.sv csl_drain_miter_pkg.sv csl_drain_probe.sv
rename csl_drain_probe csl_drain_gold
read_slang -DSYNTHESIS --top csl_drain_probe gate/csl_pkg.sv gate/csl_drain.sv csl_drain_miter_pkg.sv csl_drain_probe.sv
rename csl_drain_probe csl_drain_gate
read_slang --top csl_drain_miter gold/csl_pkg.sv csl_drain_miter_pkg.sv csl_drain_miter.sv
prep -top csl_drain_miter

[files]
gold/csl_pkg.sv rtl/csl_pkg.sv
gold/csl_drain.sv rtl/csl_drain.sv
gate/csl_pkg.sv gate/rtl/csl_pkg.sv
gate/csl_drain.sv gate/rtl/csl_drain.sv
dv/mutants/miter/csl_drain_miter_pkg.sv
dv/mutants/miter/csl_drain_probe.sv
dv/mutants/miter/csl_drain_miter.sv
