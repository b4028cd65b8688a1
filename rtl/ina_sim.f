rtl/macros/fakeregfile_128x64.sv
rtl/ctrl/ina_ctrl_counter_chk.sv
rtl/commit/ina_commit_reference_chk.sv
rtl/common/ina_shift_queue_chk.sv
rtl/fp/ina_fp32_add_chk.sv
rtl/fp/ina_fp32_twosum_chk.sv
rtl/ingress/ina_ingress_chk.sv
rtl/commit/ina_commit_chk.sv
rtl/commit/ina_commit_state_chk.sv
rtl/sched/ina_sched_chk.sv
rtl/datapath/ina_datapath_chk.sv
rtl/egress/ina_egress_chk.sv
rtl/egress/ina_result_queue_chk.sv
rtl/ctrl/ina_ctrl_chk.sv
