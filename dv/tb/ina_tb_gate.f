--timescale 1ns/1ps
rtl/macros/fakeregfile_128x64.sv
+incdir+dv/tb
+incdir+dv/model
dv/tb/ina_tb_if.sv
dv/tb/ina_tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_reset_x.sv
