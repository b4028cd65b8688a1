# Restores reset recovery and removal timing after placement

# The constraints cut these checks while the synchronized reset is one
# unbuffered net. Placement has buffered it by now, so the repair after clock
# tree synthesis sees the real reset tree.
unset_path_exceptions -to [all_registers -async_pins]
