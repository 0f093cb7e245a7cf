# The reset tree is built in placement, so recovery and removal are left
# out of the repair here. Unbuffered, the reset nets of some 20,000 pins
# showed -113 ns, and the repair upsized 47,000 gates in chasing them. The
# flow sources this file inside a procedure, hence the global name.
set ::sta_recovery_removal_checks_enabled 0
