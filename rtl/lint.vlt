`verilator_config
// The package holds constants and types for every unit and for the
// testbench, so some of them are unused in any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ina_pkg.sv"
// The transport's package is shared by its units in the same way.
lint_off -rule UNUSEDPARAM -file "*rtl/rdma/ina_rdma_pkg.sv"
