// Classes of the requester's unit testbench
package ina_req_tb_pkg;
  import ina_rdma_pkg::*;

  `include "ina_req_tb_ref.sv"

endpackage
