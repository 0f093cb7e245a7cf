# The reset tree is built in placement, so recovery and removal are left
# out of the repair here. Unbuffered, the reset nets of some 20,000 pins
# showed -113 ns, and the repair upsized 47,000 gates in chasing them. The
# flow sources this file inside a procedure, hence the global name.
set ::sta_recovery_removal_checks_enabled 0

# Synthesis leaves no logic whose outputs nothing reads, but for the logic
# behind outputs of the kept modules that nothing in the design reads (some
# 11,000 cells), which each module needs to equal its RTL when it is proved
# alone. The floorplan step next removes all such logic, so that step is left
# out. Setup repair also takes out cells that drive nothing, and left a unit's
# output undriven, so the last cell before each net that has no reader is kept
# as it stands; the logic before it then has a reader and stays too.
proc eliminate_dead_logic {} {
  puts "floorplan_pre.tcl: logic behind unread outputs of modules kept"
}
set unread_drivers 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getBTerms]] > 0} {
    continue
  }
  set loads 0
  set drivers {}
  foreach iterm [$net getITerms] {
    if {[$iterm isInputSignal]} {
      incr loads
    } elseif {[$iterm isOutputSignal]} {
      lappend drivers [$iterm getInst]
    }
  }
  if {$loads == 0} {
    foreach inst $drivers {
      $inst setDoNotTouch 1
      incr unread_drivers
    }
  }
}
puts "floorplan_pre.tcl: $unread_drivers cells before unread nets kept as they stand"

# A kept module's port counts as a reader only if its own side reads the net.
proc net_reaches_reader {module_net from} {
  foreach iterm [$module_net getITerms] {
    if {[$iterm isInputSignal]} {
      return 1
    }
  }
  if {[llength [$module_net getBTerms]] > 0} {
    return 1
  }
  foreach module_iterm [$module_net getModITerms] {
    set port [$module_iterm getChildModBTerm]
    if {$module_iterm ne $from && [$port getIoType] eq "INPUT"
        && [net_reaches_reader [$port getModNet] $port]} {
      return 1
    }
  }
  foreach port [$module_net getModBTerms] {
    if {$port eq $from || [$port getIoType] ne "OUTPUT"} {
      continue
    }
    set module_iterm [$port getParentModITerm]
    if {$module_iterm ne "NULL" && [net_reaches_reader [$module_iterm getModNet] $module_iterm]} {
      return 1
    }
  }
  return 0
}

# NETS TO PORTS THAT NOTHING READS
# Setup repair in the clock tree step moves the cell loads of a net to a new
# driver and leaves behind the branch that ends only at ports of kept modules
# that leave it unread, so that branch floats in the routed netlist (bit 3 of
# slope_up into u_tdet and u_ref_seq, and nine more). Every net with such a
# branch is left as it stands. Reset nets are not, since their trees are built
# in placement.
set dead_branches [dict create]
foreach module_inst [[ord::get_db_block] getModInsts] {
  foreach module_iterm [$module_inst getModITerms] {
    set port [$module_iterm getChildModBTerm]
    set outside [$module_iterm getModNet]
    set inside [$port getModNet]
    if {$outside eq "NULL" || $inside eq "NULL"} {
      continue
    }
    if {[$port getIoType] eq "INPUT"} {
      set branch_read [net_reaches_reader $inside $port]
      set module_net $outside
    } else {
      set branch_read [net_reaches_reader $outside $module_iterm]
      set module_net $inside
    }
    if {!$branch_read} {
      set net [$module_net findRelatedNet]
      if {$net ne "NULL"} {
        dict set dead_branches $net 1
      }
    }
  }
}
set kept_nets 0
set reset_nets 0
foreach net [dict keys $dead_branches] {
  set reset 0
  foreach iterm [$net getITerms] {
    if {[[$iterm getMTerm] getName] in {RESETN SETN}} {
      set reset 1
      break
    }
  }
  if {$reset} {
    incr reset_nets
  } else {
    $net setDoNotTouch 1
    incr kept_nets
  }
}
puts "floorplan_pre.tcl: $kept_nets nets with branches to unread ports kept as they stand, $reset_nets reset nets left to repair"

# The router's own settings, if the Makefile names a file of them. They are
# stored in the design, so the later steps keep them.
if {[info exists ::env(AG_PNR_SETTINGS)] && $::env(AG_PNR_SETTINGS) ne ""} {
  source $::env(AG_PNR_SETTINGS)
}
