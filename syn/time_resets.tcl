# the reset net is buffered from the clock tree on, so its pins are timed for
# recovery and removal and repaired with the data paths
sta::set_recovery_removal_checks_enabled 1
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
