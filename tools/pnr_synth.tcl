# Synthesis of one layout unit, with the stages that guide its equivalence check
# usage: gatesyn tools/pnr_synth.tcl TOP FILELIST OUT_DIR THREADS DEFINES SOURCES LIB..
# DEFINES and SOURCES are comma-separated lists or "-". The file list's
# +define+ lines are added to DEFINES, and SOURCES follow the file list.
lassign $argv top filelist out threads define_arg source_arg
set libs [lrange $argv 6 end]
file mkdir $out

# Read the libraries, the time unit coming from the first
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Collect the sources and the defines of the file list
set defines {}
if {$define_arg ne "-"} {
  set defines [split $define_arg ,]
}
set sources {}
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
if {$source_arg ne "-"} {
  lappend sources {*}[split $source_arg ,]
}
lappend sources rtl/sim/fakeram7_64x256.sv

set read_options [list -top $top -include rtl -blackbox fakeram7_64x256]
foreach define $defines {
  if {![string match "*=*" $define]} {
    set define "$define=1"
  }
  lappend read_options -define $define
}
puts "pnr_synth: $top, defines [join $defines { }]"
set_design_rules -same_polarity
read_rtl {*}$read_options $sources
link_design $top
read_sdc syn/csl_lsu.sdc

# Write the reference for the equivalence check before synthesis changes the design
write_reference -findings $out/ref.findings $out/ref.v

# Synthesize, then write the netlist and the estimate
puts "pnr_synth: synthesizing $top"
synthesize -stages $out/stages
write_verilog $out/$top.v
report_design_area
report_estimate -path_count 2
report_wns
