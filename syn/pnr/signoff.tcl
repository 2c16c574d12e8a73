# Sign-off figures of a routed unit

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count cells and area, without fill, tap and other physical-only cells
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report "signoff: cells $cells"
puts $report "signoff: macros $macros"
puts $report [format "signoff: area %.1f" $area]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signoff: unrouted $unrouted"

# Report the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "signoff: setup %s %.1f" $corner $setup]
  puts $report [format "signoff: hold %s %.1f" $corner $hold]
}

# Collect the port delays in force from the constraints the timer writes
namespace eval signoff {
  variable port_bits [dict create]
  variable clock_ports [dict create]
  variable port_delays [dict create input {} output {}]
  variable delay_count 0
}

proc ::signoff::port_names {patterns} {
  set names {}
  foreach pattern $patterns {
    if {[dict exists $::signoff::port_bits $pattern]} {
      lappend names $pattern
      continue
    }
    set glob [string map {[ \\[ ] \\]} $pattern]
    foreach name [dict keys $::signoff::port_bits] {
      if {[string match $glob $name]} {
        lappend names $name
      }
    }
  }
  return $names
}

proc ::signoff::record_clock {args} {
  foreach name [lindex $args end] {
    dict set ::signoff::clock_ports $name 1
  }
  return ""
}

proc ::signoff::record_delay {direction args} {
  set kinds {min max}
  set edges {rise fall}
  set positional {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    switch -- $word {
      -clock - -reference_pin { incr index }
      -min - -max { set kinds [string range $word 1 end] }
      -rise - -fall { set edges [string range $word 1 end] }
      default {
        if {![string match -* $word]} {
          lappend positional $word
        }
      }
    }
  }
  foreach name [lindex $positional end] {
    foreach kind $kinds {
      foreach edge $edges {
        dict set ::signoff::port_delays $direction $name $kind $edge 1
      }
    }
  }
  incr ::signoff::delay_count
  return ""
}

foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    dict set ::signoff::port_bits [$bterm getName] [$bterm getIoType]
  }
}
set constraints_file $::env(REPORTS_DIR)/6_signoff_constraints.sdc
write_sdc $constraints_file
set reader [interp create -safe]
$reader eval {proc unknown {args} {return ""}}
$reader alias get_ports ::signoff::port_names
$reader alias get_clocks list
$reader alias create_clock ::signoff::record_clock
$reader alias set_input_delay ::signoff::record_delay input
$reader alias set_output_delay ::signoff::record_delay output
set handle [open $constraints_file]
$reader eval [read $handle]
close $handle
interp delete $reader

# Count data ports without a minimum or a maximum delay, each edge of each
foreach direction {input output} {
  set ports($direction) {}
  foreach kind {min max} {
    set missing($direction,$kind) {}
  }
}
dict for {name io_type} $::signoff::port_bits {
  if {[dict exists $::signoff::clock_ports $name]} {
    continue
  }
  foreach direction {input output} {
    if {$io_type ne "INOUT" && $io_type ne [string toupper $direction]} {
      continue
    }
    lappend ports($direction) $name
    foreach kind {min max} {
      foreach edge {rise fall} {
        if {![dict exists $::signoff::port_delays $direction $name $kind $edge]} {
          lappend missing($direction,$kind) $name
          break
        }
      }
    }
  }
}
puts $report "signoff: port delays read $::signoff::delay_count"
foreach direction {input output} {
  puts $report "signoff: data ${direction}s [llength $ports($direction)]"
  foreach kind {min max} {
    puts $report "signoff: ${direction}s without $kind delay [llength $missing($direction,$kind)]"
    foreach name $missing($direction,$kind) {
      puts $report "signoff:   no $kind $direction delay on $name"
    }
  }
}

# Run the timer's own checks of port delays and endpoints as well, and keep
# its list of what they find
close $report
foreach {check option} {input_delays -no_input_delay output_delays -no_output_delay
    endpoints -unconstrained_endpoints} {
  set clean($check) [check_setup -verbose $option >> $report_file]
}
set report [open $report_file a]
foreach check {input_delays output_delays endpoints} {
  puts $report "signoff: timer check of $check [expr {$clean($check) == 1 ? "clean" : "failed"}]"
}
close $report

# Keep the worst paths of each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set path_file $::env(REPORTS_DIR)/6_signoff_${corner}_${delay}.rpt
    report_checks -path_delay $delay -corner $corner -format full -fields {slew fanout} \
      -group_path_count 3 > $path_file
  }
}
puts "signoff: figures in $report_file"
