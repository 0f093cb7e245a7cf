# The reset tree is built in placement, so recovery and removal are left
# out of the repair here. Unbuffered, the reset nets of some 20,000 pins
# showed -113 ns, and the repair upsized 47,000 gates in chasing them. The
# flow sources this file inside a procedure, hence the global name.
set ::sta_recovery_removal_checks_enabled 0

# The floorplan step next removes logic whose outputs nothing reads. Synthesis
# left none but the logic behind outputs of the kept modules that the top does
# not read (some 11,000 cells), which each module needs to equal its RTL when
# it is proved alone. So that step is left out, and that logic is laid out.
proc eliminate_dead_logic {} {
  puts "floorplan_pre.tcl: logic behind unread outputs of modules kept"
}

# The router's own settings, if the Makefile names a file of them. They are
# stored in the design, so the later steps keep them.
if {[info exists ::env(AG_PNR_SETTINGS)] && $::env(AG_PNR_SETTINGS) ne ""} {
  source $::env(AG_PNR_SETTINGS)
}
