# Restores reset recovery and removal timing after placement

# The constraints cut these checks while the synchronized reset is one
# unbuffered net. Placement has buffered it by now, so the repair after clock
# tree synthesis sees the real reset tree.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
