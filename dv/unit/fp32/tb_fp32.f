+incdir+dv/model
rtl/common/ina_pkg.sv
rtl/fp/ina_fp32_pkg.sv
rtl/fp/ina_fp32_align.sv
rtl/fp/ina_fp32_add.sv
rtl/fp/ina_fp32_twosum.sv
rtl/fp/ina_fp32_add_chk.sv
rtl/fp/ina_fp32_twosum_chk.sv
dv/unit/fp32/tb_fp32.sv
