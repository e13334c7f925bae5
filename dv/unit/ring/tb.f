rtl/pkg/sst_pkg.sv
rtl/ring/sst_shootdown_ring.sv
rtl/ring/sst_shootdown_ring_checker.sv
dv/unit/ring/tb_ring_env.sv
dv/unit/ring/tb_ring.sv
