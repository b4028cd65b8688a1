--timescale 1ns/1ps
-f rtl/ina.f
-f rtl/ina_sim.f
+incdir+dv/tb
+incdir+dv/model
dv/tb/ina_tb_if.sv
dv/tb/ina_tb_pkg.sv
dv/tb/tb_top.sv
