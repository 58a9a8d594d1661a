# Placement has buffered the reset tree, so the recovery and removal checks
# of the asynchronous pins are timed from here on.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
