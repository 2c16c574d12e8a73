# Mutant 50 against the LQ completion slots

[gold]
read_slang -DSYNTHESIS --top csl_lq_complete rtl/csl_pkg.sv rtl/csl_lq_complete.sv
prep -top csl_lq_complete
opt_clean

[gate]
read_slang -DSYNTHESIS --top csl_lq_complete gate/rtl/csl_pkg.sv gate/rtl/csl_lq_complete.sv
prep -top csl_lq_complete
opt_clean

[match *]
nodefault
gold-match *_i
gold-match *_o

# The unit has no state, so one induction step is a full proof
[strategy bitwuzla]
use sby
engine smtbmc bitwuzla
depth 1

# One partition, so that the solver merges the unchanged logic at once
[partition *]
merge *
