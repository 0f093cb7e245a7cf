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

# The router's own settings, if the Makefile names a file of them. They are
# stored in the design, so the later steps keep them.
if {[info exists ::env(AG_PNR_SETTINGS)] && $::env(AG_PNR_SETTINGS) ne ""} {
  source $::env(AG_PNR_SETTINGS)
}
