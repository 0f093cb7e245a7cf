proc need_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta_corners.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

set out_dir [need_env AG_STA_OUT]
set setup_report $out_dir/sta_setup_slow.txt
set hold_report $out_dir/sta_hold_fast.txt
set summary $out_dir/sta_summary.txt
set path_count 10
file delete -force $setup_report $hold_report $summary

# CORNERS
define_corners slow fast
foreach lib [need_env AG_STA_SLOW_LIBS] {
  read_liberty -corner slow $lib
}
foreach lib [need_env AG_STA_FAST_LIBS] {
  read_liberty -corner fast $lib
}

read_verilog [need_env AG_STA_NETLIST]
link_design [need_env AG_STA_TOP]
read_sdc [need_env AG_STA_SDC]

# PORT DELAYS
# Every port but the clocks must carry both a maximum and a minimum delay.
proc port_delay_gaps {} {
  set sdc_copy [file join $::out_dir port_delays.sdc]
  write_sdc -no_timestamp $sdc_copy
  set channel [open $sdc_copy r]
  set text [read $channel]
  close $channel
  file delete $sdc_copy
  array set given {}
  foreach line [split $text "\n"] {
    if {![regexp {^set_(input|output)_delay\s} $line]} {
      continue
    }
    set kinds {}
    if {[regexp {\s-min\s} $line]} {
      lappend kinds min
    }
    if {[regexp {\s-max\s} $line]} {
      lappend kinds max
    }
    if {$kinds eq ""} {
      set kinds {min max}
    }
    foreach {match braced plain} [regexp -all -inline {\[get_ports (?:\{([^\}]*)\}|([^\s\]]+))\]} $line] {
      foreach name [concat $braced $plain] {
        foreach kind $kinds {
          set given($name,$kind) 1
        }
      }
    }
  }
  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }
  set gaps {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    foreach kind {min max} {
      if {![info exists given($name,$kind)]} {
        lappend gaps "$name $kind"
      }
    }
  }
  return $gaps
}

set gaps [port_delay_gaps]
if {[llength $gaps] > 0} {
  puts stderr "sta_corners.tcl: ports without a delay: [join [lrange $gaps 0 19] {, }]"
  exit 1
}

# A routed layout brings its parasitics and its clock tree. Before placement the reset net has
# no buffer tree, so its recovery checks and the paths from the reset synchronizer are left
# to the layout's timing.
if {[info exists env(AG_STA_SPEF)] && $env(AG_STA_SPEF) ne ""} {
  read_spef -corner slow $env(AG_STA_SPEF)
  read_spef -corner fast $env(AG_STA_SPEF)
  set_propagated_clock [all_clocks]

  # The timer leaves recovery and removal out unless asked, and the release
  # of the reset copies is timed only by these checks.
  set sta_recovery_removal_checks_enabled 1
} else {
  set sta_recovery_removal_checks_enabled 0
  set reset_cells [get_cells -quiet [need_env AG_STA_RESET_CELLS]]
  if {[llength $reset_cells] > 0} {
    set_false_path -from $reset_cells
  }
}

# REPORTS
report_checks -path_delay max -corner slow -group_path_count $path_count -digits 1 > $setup_report
report_checks -path_delay min -corner fast -group_path_count $path_count -digits 1 > $hold_report

proc path_lines {kind path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set lines {}
  set start ""
  set end ""
  foreach line [split $text "\n"] {
    if {[regexp {^Startpoint: (\S+)} $line -> name]} {
      set start $name
    } elseif {[regexp {^Endpoint: (\S+)} $line -> name]} {
      set end $name
    } elseif {[regexp {^\s*(-?[0-9.]+)\s+slack} $line -> slack]} {
      lappend lines "$kind $slack $start $end"
    }
  }
  return $lines
}

set lines {}
lappend lines "port_delays_checked [llength [concat [all_inputs] [all_outputs]]]"
lappend lines [format "setup_slack_slow_ps %.1f" [worst_slack -max -corner slow]]
lappend lines [format "setup_tns_slow_ps %.1f" [total_negative_slack -max -corner slow]]
lappend lines [format "hold_slack_fast_ps %.1f" [worst_slack -min -corner fast]]
lappend lines [format "hold_tns_fast_ps %.1f" [total_negative_slack -min -corner fast]]
lappend lines [format "setup_slack_fast_ps %.1f" [worst_slack -max -corner fast]]
lappend lines [format "hold_slack_slow_ps %.1f" [worst_slack -min -corner slow]]
lappend lines {*}[path_lines setup_path_slow $setup_report]
lappend lines {*}[path_lines hold_path_fast $hold_report]

set channel [open $summary w]
puts $channel [join $lines "\n"]
close $channel
