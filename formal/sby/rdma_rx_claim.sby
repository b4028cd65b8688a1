# Unbounded, k-induction at depth 4 from reset
[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc yices

[script]
read_slang --top ina_rdma_rx ina_rdma_pkg.sv ina_shift_queue.sv ina_formal_rdma_rx.sv ina_rdma_rx.sv
prep -top ina_rdma_rx
async2sync

[files]
../../rtl/rdma/ina_rdma_pkg.sv
../../rtl/common/ina_shift_queue.sv
ina_formal_rdma_rx.sv
../../rtl/rdma/ina_rdma_rx.sv
