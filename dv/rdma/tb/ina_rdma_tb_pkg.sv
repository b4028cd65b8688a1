// Classes of the transport testbenches

// verilator lint_off DECLFILENAME
// verilator lint_off VARHIDDEN
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// Waived for the class files below: they are included into one package,
// constructors take arguments named after the members they set, header fields
// and counters of different widths are mixed in arithmetic on purpose, and
// some fields and constants serve only some of the tests.

package ina_rdma_tb_pkg;
  import ina_rdma_pkg::*;

  // The behavioural ends of the model's own check feed a link
  typedef class ina_rdma_channel;

  `include "ina_rdma_tb_bfm.sv"
  `include "ina_rdma_tb_axi_mem.sv"
  `include "ina_rdma_tb_scoreboard.sv"
  `include "ina_rdma_tb_model.sv"
  `include "ina_rdma_tb_channel.sv"
  `include "ina_rdma_tb_tests_model.sv"
  `include "ina_rdma_tb_env.sv"
  `include "ina_rdma_tb_tests.sv"
  `include "ina_rdma_tb_tests_stress.sv"
  `include "ina_rdma_tb_peer.sv"
  `include "ina_rdma_tb_tests_directed.sv"
  `include "ina_rdma_tb_tests_directed_findings.sv"

endpackage

// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
// verilator lint_on VARHIDDEN
// verilator lint_on DECLFILENAME
