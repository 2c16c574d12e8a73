# Mutant 40 against the drain, two entries, from reset

[gold]
read_slang -DSYNTHESIS --top csl_drain_proof rtl/csl_pkg.sv rtl/csl_drain.sv dv/mutants/eqy/csl_drain_proof.sv
prep -top csl_drain_proof
flatten
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --top csl_drain_proof gate/rtl/csl_pkg.sv gate/rtl/csl_drain.sv dv/mutants/eqy/csl_drain_proof.sv
prep -top csl_drain_proof
flatten
memory_map
opt_clean

# Cut at the ports and at the registers that held_q cannot reach. The entry
# order, the held bits and the held count stay whole in both copies, because
# a cut there would let an entry turn valid without its allocation.
[match *]
nodefault
gold-match *_i
gold-match switch_acked_o
gold-match u_drain.outstanding_q
gold-match u_drain.idle_q
gold-match u_drain.line_q
gold-match u_drain.recent_valid_q
gold-match u_drain.recent_index_q
gold-match u_drain.recent_sq_id_q
gold-match u_drain.lock_q
gold-match u_drain.active_q
gold-match u_drain.barrier_q
gold-match u_drain.closed_q

[strategy pdr]
use sby
engine abc pdr
