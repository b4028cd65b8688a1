rtl/common/ina_pkg.sv
rtl/common/ina_reset_sync.sv
rtl/common/ina_ram_1r1w.sv
rtl/common/ina_shift_queue.sv
rtl/fp/ina_fp32_pkg.sv
rtl/fp/ina_fp32_align.sv
rtl/fp/ina_fp32_add.sv
rtl/fp/ina_fp32_twosum.sv
rtl/ingress/ina_ingress.sv
rtl/commit/ina_flow_table.sv
rtl/commit/ina_slot_table.sv
rtl/commit/ina_classify.sv
rtl/commit/ina_teardown.sv
rtl/commit/ina_commit.sv
rtl/sched/ina_sched.sv
rtl/datapath/ina_phase_update.sv
rtl/datapath/ina_fold.sv
rtl/datapath/ina_acc_store.sv
rtl/datapath/ina_datapath.sv
rtl/egress/ina_result_store.sv
rtl/egress/ina_send_queue.sv
rtl/egress/ina_result_queue.sv
rtl/egress/ina_egress_stream.sv
rtl/egress/ina_egress.sv
rtl/ctrl/ina_ctrl_counters.sv
rtl/ctrl/ina_ctrl.sv
rtl/top/ina_top.sv
