`verilator_config
// Macro model pins are fixed by the hard macro
lint_off -rule UNUSEDSIGNAL -file "*fakeram7_64x256.sv"
// Assertions sample the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
// Shared package constants and address helpers are used by some units only
lint_off -rule UNUSEDPARAM -file "*csl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*csl_pkg.sv"
// The atomics unit reads only some fields of its records and of the slice and L2 structs
lint_off -rule UNUSEDSIGNAL -file "*csl_amo*.sv" -match "Bits of *"
// Only the atomics unit reads the record id of a flush, the low bits of csl_flush_t
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of * are not used: 'flush*'[3:0]"
