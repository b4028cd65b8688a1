+incdir+dv/rdma/unit/requester
rtl/rdma/ina_rdma_pkg.sv
rtl/rdma/ina_rdma_req_pkg.sv
rtl/common/ina_ram_1r1w.sv
rtl/common/ina_shift_queue.sv
rtl/macros/fakeregfile_128x64.sv
rtl/rdma/ina_rdma_req_ack.sv
rtl/rdma/ina_rdma_req_select.sv
rtl/rdma/ina_rdma_req_table.sv
rtl/rdma/ina_rdma_req_flags.sv
rtl/rdma/ina_rdma_req_window.sv
rtl/rdma/ina_rdma_req_complete.sv
rtl/rdma/ina_rdma_req_send.sv
rtl/rdma/ina_rdma_requester.sv
rtl/common/ina_shift_queue_chk.sv
rtl/rdma/ina_rdma_requester_chk.sv
dv/rdma/unit/requester/ina_req_tb_pkg.sv
dv/rdma/unit/requester/tb_requester.sv
