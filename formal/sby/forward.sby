# Unbounded, k-induction at depth 6 with the lemmas assumed
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D INA_FORMAL_ASSUME_LEMMAS -G NUM_FLOWS=2 -G NUM_SLOTS=4 --top ina_commit ina_pkg.sv ina_commit_reference_chk.sv ina_flow_table.sv ina_slot_table.sv ina_classify.sv ina_teardown.sv ina_commit.sv ina_formal_env.sv ina_formal_lemmas.sv ina_formal_forward.sv
prep -top ina_commit

[files]
../../rtl/common/ina_pkg.sv
../../rtl/commit/ina_commit_reference_chk.sv
../../rtl/commit/ina_flow_table.sv
../../rtl/commit/ina_slot_table.sv
../../rtl/commit/ina_classify.sv
../../rtl/commit/ina_teardown.sv
../../rtl/commit/ina_commit.sv
ina_formal_env.sv
ina_formal_lemmas.sv
ina_formal_forward.sv
