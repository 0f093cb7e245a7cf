# SETTINGS FROM THE ENVIRONMENT
proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

proc need_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# FILE LIST
# Only what rtl/*.f files use is understood: +incdir+, nested -f and -F, ${NAME}, // comments.
proc read_file_list {path sources_name includes_name} {
  upvar $sources_name sources
  upvar $includes_name includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    while {[regexp {\$\{([A-Za-z_][A-Za-z0-9_]*)\}} $line -> name]} {
      set line [string map [list "\${$name}" [need_env $name]] $line]
    }
    if {$line eq ""} {
      continue
    } elseif {[string match +incdir+* $line]} {
      foreach folder [split [string range $line 8 end] +] {
        if {$folder ne "" && $folder ni $includes} {
          lappend includes $folder
        }
      }
    } elseif {[regexp {^-([fF])\s+(\S+)$} $line -> kind nested]} {
      if {$kind eq "F" && [file pathtype $nested] ne "absolute"} {
        set nested [file join [file dirname $path] $nested]
      }
      read_file_list $nested sources includes
    } elseif {[string index $line 0] in {- +}} {
      error "synth.tcl: $path: option not understood: $line"
    } elseif {$line ni $sources} {
      lappend sources $line
    }
  }
}

set top [env_or AG_SYNTH_TOP ag_top]
set file_list [need_env AG_SYNTH_FILE_LIST]
set sdc_file [need_env AG_SYNTH_SDC]
set out_dir [need_env AG_SYNTH_OUT]
set stage_dir $out_dir/stages

file mkdir $out_dir
file delete -force $stage_dir

# LIBRARIES
set_thread_count [env_or AG_SYNTH_THREADS 2]
foreach lib [need_env AG_SYNTH_LIBS] {
  read_liberty $lib
}
read_lef -tech [need_env AG_SYNTH_TECH_LEF]
read_lef -library [need_env AG_SYNTH_CELL_LEF]

set_dont_use [env_or AG_SYNTH_DONT_USE {}]
set_tie_cells -high [need_env AG_SYNTH_TIE_HIGH] -low [need_env AG_SYNTH_TIE_LOW]

# DESIGN
set sources {}
set includes {}
read_file_list $file_list sources includes
set read_options [list -top $top -ignore_assertions]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach module [env_or AG_SYNTH_BLACKBOXES {}] {
  lappend read_options -blackbox $module
}
foreach parameter [env_or AG_SYNTH_PARAMETERS {}] {
  lappend read_options -parameter $parameter
}
# A box with parameters is named by their values, as in the reference, because
# the checker refuses parameters on an instance.
if {[env_or AG_SYNTH_BOXES_BY_PARAMETERS 0]} {
  lappend read_options -boxes_by_parameters
}
# Modules named in AG_SYNTH_KEEP_MODULES stay modules of their own, with the
# names, ports and directions of the text and nothing optimised over their
# borders, each built where it stands with the times of the whole design.
set keep_modules [env_or AG_SYNTH_KEEP_MODULES {}]
if {$keep_modules ne ""} {
  set_keep_hierarchy -in_place $keep_modules
}
read_rtl {*}$read_options {*}$sources

# Registers keep their polarity so that the equivalence check can pair them.
set_design_rules -same_polarity
set_reset_inputs [env_or AG_SYNTH_RESET rst_ni]
read_sdc $sdc_file

# BUILD
synthesize -effort [env_or AG_SYNTH_EFFORT medium] -stages $stage_dir

write_netlist $out_dir/$top.v

# Reference for the equivalence check, read from the same sources as the netlist
write_reference -findings $out_dir/${top}_ref.findings $out_dir/${top}_ref.v

# REPORTS
# The full reports stay in the tool's own words. The summary holds plain key and value lines
# for the project's parser, which fails on a missing key.
set report $out_dir/synth_report.txt
set summary $out_dir/synth_summary.txt
set endpoints $out_dir/synth_endpoints.txt
set path_count [env_or AG_SYNTH_PATH_COUNT 10]
set endpoint_count [env_or AG_SYNTH_ENDPOINT_COUNT 100000]
file delete -force $report $summary $endpoints

proc section {title} {
  set channel [open $::report a]
  puts $channel "\n=== $title"
  close $channel
}

section "results"
report_results >> $report
section "estimate"
report_estimate -path_count 4 >> $report
section "endpoints"
report_checks -path_count $path_count -format end -digits 1 >> $report
section "paths"
report_checks -path_count $path_count -digits 1 >> $report
report_checks -path_count $endpoint_count -format end -digits 1 > $endpoints
section "cells"
report_cell_usage >> $report
section "self check"
report_self_check >> $report

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set text [read_text $report]
set lines {}
foreach key {cells registers area} {
  if {[regexp -line "^$key (\\S+)\$" $text -> value]} {
    lappend lines "$key $value"
  }
}

# Worst setup slack by ideal clocks and wires by fan-out
set worst [worst_slack -max]
if {$worst < 1e29} {
  lappend lines [format "setup_slack_ideal_ps %.1f" $worst]
  lappend lines [format "setup_tns_ideal_ps %.1f" [total_negative_slack -max]]
}

# Worst setup slack of the layout estimate, the least over the path kinds
set estimate {}
foreach {match slack} [regexp -all -inline -line {^Path from .* slack (-?[0-9.]+)$} $text] {
  if {$estimate eq "" || $slack < $estimate} {
    set estimate $slack
  }
}
if {$estimate ne ""} {
  lappend lines [format "setup_slack_estimate_ps %.1f" $estimate]
}

set pattern {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$}
foreach {match endpoint slack startpoint} [regexp -all -inline -line $pattern $text] {
  lappend lines "setup_path $slack $startpoint $endpoint"
}

foreach {match endpoint slack startpoint} [regexp -all -inline -line $pattern [read_text $endpoints]] {
  lappend lines "endpoint $slack $startpoint $endpoint"
}

set channel [open $summary w]
puts $channel [join $lines "\n"]
close $channel
