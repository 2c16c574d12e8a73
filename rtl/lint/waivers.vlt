`verilator_config
// Macro model pins are fixed by the hard macro
lint_off -rule UNUSEDSIGNAL -file "*/rtl/sim/fakeram7_64x256.sv"
