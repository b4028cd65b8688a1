# gatesyn settings for the layout's synthesis, read through SYNTH_GATESYN_TCL

set_reset_inputs rst_n

# The equivalence check compares stored values, so no register may keep its
# complement.
set_design_rules -same_polarity
