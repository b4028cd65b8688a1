rtl/macros/fakeregfile_128x64.sv
rtl/common/ina_shift_queue_chk.sv
rtl/rdma/ina_rdma_ctrl_chk.sv
rtl/rdma/ina_rdma_timers_chk.sv
rtl/rdma/ina_rdma_rx_chk.sv
rtl/rdma/ina_rdma_place_chk.sv
rtl/rdma/ina_rdma_fetch_chk.sv
rtl/rdma/ina_rdma_tx_sched_chk.sv
rtl/rdma/ina_rdma_tx_egress_chk.sv
rtl/rdma/ina_rdma_responder_chk.sv
rtl/rdma/ina_rdma_requester_chk.sv
