`verilator_config
// Coverage exclusions, one entry per reason

// The macro model stands in for the ASAP7 SRAM and is not shipped RTL
coverage_off -file "*rtl/sim/fakeram7_64x256.sv"
