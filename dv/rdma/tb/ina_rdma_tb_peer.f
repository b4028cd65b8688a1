--timescale 1ns/1ps
-f rtl/rdma.f
-f rtl/rdma_sim.f
+incdir+dv/rdma/tb
dv/rdma/tb/ina_rdma_tb_if.sv
dv/rdma/tb/ina_rdma_tb_pkg.sv
dv/rdma/tb/tb_rdma_peer.sv
