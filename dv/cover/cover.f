dv/cover/sst_l1_array_cover.sv
dv/cover/sst_l1_tlb_cover.sv
dv/cover/sst_axi_port_cover.sv
dv/cover/sst_l2_slice_cover.sv
dv/cover/sst_regs_cover.sv
dv/cover/sst_shootdown_ring_cover.sv
dv/cover/sst_walk_cache_cover.sv
dv/cover/sst_walk_step_cover.sv
dv/cover/sst_walker_pool_cover.sv
dv/cover/sst_xbar_cover.sv
dv/cover/sst_walk_watch_cover.sv
