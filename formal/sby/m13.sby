# Unbounded, k-induction at depth 1 from reset, with the equal-state lemmas.
# run_proofs.sh plants the mutant in a copy and sets MUTANT_COPY.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -G NUM_FLOWS=2 -G NUM_SLOTS=4 --top ina_formal_m13 ina_pkg.sv ina_flow_table.sv ina_slot_table.sv ina_classify.sv ina_teardown.sv ina_commit.sv ina_commit_m13.sv ina_formal_m13.sv
prep -top ina_formal_m13

[files]
../../rtl/common/ina_pkg.sv
../../rtl/commit/ina_flow_table.sv
../../rtl/commit/ina_slot_table.sv
../../rtl/commit/ina_classify.sv
../../rtl/commit/ina_teardown.sv
../../rtl/commit/ina_commit.sv
$MUTANT_COPY/ina_commit_m13.sv
ina_formal_m13.sv
