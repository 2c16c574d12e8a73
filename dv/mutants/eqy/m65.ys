# Mutant 65 against STB1

# Read the original and the mutant
read_slang -DSYNTHESIS --top csl_stb1 rtl/csl_pkg.sv rtl/csl_stb1.sv
prep -top csl_stb1
memory_map
opt_clean
rename csl_stb1 gold
design -stash gold
read_slang -DSYNTHESIS --top csl_stb1 gate/rtl/csl_pkg.sv gate/rtl/csl_stb1.sv
prep -top csl_stb1
memory_map
opt_clean
rename csl_stb1 gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Match every name but the free entry and its flag, which are formed together
async2sync
equiv_make -blacklist dv/mutants/eqy/m65.blacklist gold gate equiv
hierarchy -top equiv

# Prove each matched pair from its own cone, with the other pairs as cut
# points, and fail on any left unproven
equiv_simple
equiv_status -assert
