rtl/pkg/sst_pkg.sv
rtl/walker/sst_walk_cache.sv
rtl/walker/sst_walk_cache_checker.sv
dv/unit/walk_cache/tb_walk_cache_pkg.sv
dv/unit/walk_cache/tb_walk_cache_env.sv
dv/unit/walk_cache/tb_walk_cache.sv
