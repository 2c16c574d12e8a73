# Cassiar-LSU timing constraints (times in ps, the unit of the standard cells)

set clock_period 2500
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Every data port has a minimum and a maximum delay
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# The reset is asynchronous and is timed as a data pin only after placement
set_false_path -from [get_ports rst_ni]

# The dispatch response is combinational in the cycle of the transfer, because
# a registered response would give one group the ids of the group before it.
# The path runs from dispatch_i through the LQ and STB2 to the response, so the
# core must drive the group and take the ids within a quarter of the cycle each,
# which leaves the LSU half the cycle. The STB2 unit names its share of the
# response dispatch_sq_id_o.
set dispatch_max [expr {0.25 * $clock_period}]
set dispatch_inputs [get_ports -quiet {dispatch_i}]
set dispatch_outputs [get_ports -quiet {dispatch_rsp_o dispatch_sq_id_o}]
if {[llength $dispatch_inputs] > 0} {
  set_input_delay -max $dispatch_max -clock core_clk $dispatch_inputs
  set_input_delay -min $input_min -clock core_clk $dispatch_inputs
}
if {[llength $dispatch_outputs] > 0} {
  set_output_delay -max $dispatch_max -clock core_clk $dispatch_outputs
  set_output_delay -min $output_min -clock core_clk $dispatch_outputs
}
