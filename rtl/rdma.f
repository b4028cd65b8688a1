rtl/rdma/ina_rdma_pkg.sv
rtl/rdma/ina_rdma_req_pkg.sv
rtl/rdma/ina_rdma_resp_pkg.sv
rtl/common/ina_reset_sync.sv
rtl/common/ina_ram_1r1w.sv
rtl/common/ina_shift_queue.sv
rtl/common/ina_counter_bank.sv
rtl/rdma/ina_rdma_ctrl_cmd.sv
rtl/rdma/ina_rdma_ctrl_cq.sv
rtl/rdma/ina_rdma_ctrl.sv
rtl/rdma/ina_rdma_timers.sv
rtl/rdma/ina_rdma_rx.sv
rtl/rdma/ina_rdma_place.sv
rtl/rdma/ina_rdma_resp_check.sv
rtl/rdma/ina_rdma_resp_advance.sv
rtl/rdma/ina_rdma_resp_decide.sv
rtl/rdma/ina_rdma_resp_table.sv
rtl/rdma/ina_rdma_resp_records.sv
rtl/rdma/ina_rdma_resp_ack.sv
rtl/rdma/ina_rdma_responder.sv
rtl/rdma/ina_rdma_req_ack.sv
rtl/rdma/ina_rdma_req_select.sv
rtl/rdma/ina_rdma_req_table.sv
rtl/rdma/ina_rdma_req_flags.sv
rtl/rdma/ina_rdma_req_window.sv
rtl/rdma/ina_rdma_req_complete.sv
rtl/rdma/ina_rdma_req_send.sv
rtl/rdma/ina_rdma_requester.sv
rtl/rdma/ina_rdma_tx_sched.sv
rtl/rdma/ina_rdma_fetch.sv
rtl/rdma/ina_rdma_tx_egress.sv
rtl/rdma/ina_rdma_tx.sv
rtl/rdma/ina_rdma_top.sv
