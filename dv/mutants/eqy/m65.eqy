# Mutant 65 against STB1

[gold]
read_slang -DSYNTHESIS --top csl_stb1 rtl/csl_pkg.sv rtl/csl_stb1.sv
prep -top csl_stb1
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --top csl_stb1 gate/rtl/csl_pkg.sv gate/rtl/csl_stb1.sv
prep -top csl_stb1
memory_map
opt_clean

# The free entry and its flag are formed together, so neither is a cut point
[match *]
gold-nomatch free_idx
gold-nomatch any_free

# Matched registers are cut points, so one induction step is a full proof
[strategy bitwuzla]
use sby
engine smtbmc bitwuzla
depth 1

# One partition, so that the solver merges the unchanged logic at once
[partition *]
merge *
