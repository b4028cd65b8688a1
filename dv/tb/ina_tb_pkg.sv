// Classes of the top-level testbench

// verilator lint_off DECLFILENAME
// verilator lint_off VARHIDDEN
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNDRIVEN
// Waived for the class files below: they are included into one package,
// constructors take arguments named after the members they set, counters and
// header fields of different widths are mixed in arithmetic on purpose, and
// some transaction fields and constants serve only some of the tests.

package ina_tb_pkg;

  // The mixed tests are dispatched from the base suite but extend the loss suite
  typedef class ina_mix_tests;

  `include "ina_tb_base.sv"
  `include "ina_tb_txn.sv"
  `include "ina_tb_scoreboard.sv"
  `include "ina_tb_model.sv"
  `include "ina_tb_drivers.sv"
  `include "ina_tb_monitor.sv"
  `include "ina_tb_workers.sv"
  `include "ina_tb_regs.sv"
  `include "ina_tb_cover.sv"
  `include "ina_tb_env.sv"
  `include "ina_tb_ctrl_port.sv"
  `include "ina_tb_ctrl_logs.sv"

  // The generic tests start the control suite, which extends them
  typedef class ina_ctrl_tests;
  `include "ina_tb_tests.sv"
  `include "ina_tb_tests_directed.sv"
  `include "ina_tb_tests_ctrl.sv"
  `include "ina_tb_tests_loss.sv"
  `include "ina_tb_tests_mix.sv"
  `include "ina_tb_tests_cover.sv"
  `include "ina_tb_tests_models.sv"
  `include "ina_tb_tests_control.sv"

endpackage

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
// verilator lint_on VARHIDDEN
// verilator lint_on DECLFILENAME
