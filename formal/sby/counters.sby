# Unbounded, k-induction at depth 4 from any counter value, reset released
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top ina_ctrl_counters ina_pkg.sv ina_ctrl_counter_chk.sv ina_ctrl_counters.sv ina_formal_counters.sv
prep -top ina_ctrl_counters

[files]
../../rtl/common/ina_pkg.sv
../../rtl/ctrl/ina_ctrl_counter_chk.sv
../../rtl/ctrl/ina_ctrl_counters.sv
ina_formal_counters.sv
