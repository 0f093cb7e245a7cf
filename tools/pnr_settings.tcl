# Settings of laypnr's own for the layout of make pnr, sourced by the floorplan
# step's hook (syn/floorplan_pre.tcl) through AG_PNR_SETTINGS. They are stored
# in the design, so every later step keeps them.

# Under link_design -hier (OPENROAD_HIERARCHICAL), steps give the kept modules
# no new ports and keep buffers, clock trees, ties and new logic to one side of
# each port (LPN-0191 names what could not), so that every module keeps the
# ports of its text and can be proved alone against its RTL.
set_opt_config -keep_module_ports 1
report_opt_config
