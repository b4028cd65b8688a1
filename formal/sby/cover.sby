# Reachability within 24 cycles of reset
[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -G NUM_FLOWS=2 -G NUM_SLOTS=4 --top ina_commit ina_pkg.sv ina_flow_table.sv ina_slot_table.sv ina_classify.sv ina_teardown.sv ina_commit.sv ina_formal_env.sv ina_formal_cover.sv
prep -top ina_commit

[files]
../../rtl/common/ina_pkg.sv
../../rtl/commit/ina_flow_table.sv
../../rtl/commit/ina_slot_table.sv
../../rtl/commit/ina_classify.sv
../../rtl/commit/ina_teardown.sv
../../rtl/commit/ina_commit.sv
ina_formal_env.sv
ina_formal_cover.sv
