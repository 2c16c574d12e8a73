# Synthesis of one top at the slow corner, with the latest paths
# usage: gatesyn tools/synth.tcl TOP FILELIST OUT_DIR THREADS LIB..   (macro libraries last)
# The netlist is written to OUT_DIR/TOP.v and the reports to standard output.
lassign $argv top filelist out threads
set libs [lrange $argv 4 end]
file mkdir $out

# Read the libraries, the time unit coming from the first
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design from its file list, with its defines and those of SYNTH_DEFINES
set sources {}
set defines {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  set defines $::env(SYNTH_DEFINES)
}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {[regexp {^\+define\+(.+)$} $line -> names]} {
    lappend defines {*}[split $names +]
  } elseif {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
    lappend sources $line
  }
}
close $handle
lappend sources rtl/sim/fakeram7_64x256.sv
set read_options [list -top $top -include rtl -blackbox fakeram7_64x256]
foreach define $defines {
  if {![string match "*=*" $define]} {
    set define "$define=1"
  }
  lappend read_options -define $define
}
puts "synth: defines [join $defines { }]"
set_design_rules -same_polarity
read_rtl {*}$read_options $sources
link_design $top
read_sdc syn/csl_lsu.sdc

# Synthesize, then write the netlist and the timing reports
puts "synth: synthesizing $top"
synthesize
write_verilog $out/$top.v
puts "synth: latest paths of each kind"
report_estimate -path_count 4
puts "synth: worst endpoints"
report_checks -path_count 20 -group_count 20 -format end
puts "synth: every failing endpoint"
report_checks -slack_max 0 -path_count 1000000 -format end
puts "synth: end of failing endpoints"
report_wns
report_tns
