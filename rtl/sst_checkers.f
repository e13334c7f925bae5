rtl/l2/sst_l2_slice_checker.sv
rtl/l2/sst_l2_mshr_checker.sv
rtl/l2/sst_l2_array_checker.sv
rtl/xbar/sst_xbar_checker.sv
rtl/axi/sst_axi_port_checker.sv
rtl/l1/sst_l1_tlb_checker.sv
rtl/walker/sst_walker_pool_checker.sv
rtl/regs/sst_regs_checker.sv
rtl/ring/sst_shootdown_ring_checker.sv
rtl/walker/sst_walk_cache_checker.sv
