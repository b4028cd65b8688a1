rtl/rdma/ina_rdma_pkg.sv
rtl/rdma/ina_rdma_resp_pkg.sv
rtl/common/ina_ram_1r1w.sv
rtl/common/ina_shift_queue.sv
rtl/macros/fakeregfile_128x64.sv
rtl/rdma/ina_rdma_resp_check.sv
rtl/rdma/ina_rdma_resp_advance.sv
rtl/rdma/ina_rdma_resp_decide.sv
rtl/rdma/ina_rdma_resp_table.sv
rtl/rdma/ina_rdma_resp_records.sv
rtl/rdma/ina_rdma_resp_ack.sv
rtl/rdma/ina_rdma_responder.sv
rtl/common/ina_shift_queue_chk.sv
rtl/rdma/ina_rdma_responder_chk.sv
+incdir+dv/rdma/unit/responder
dv/rdma/unit/responder/ina_rdma_resp_tb_pkg.sv
dv/rdma/unit/responder/tb_responder.sv
