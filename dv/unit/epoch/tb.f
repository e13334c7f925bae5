rtl/pkg/sst_pkg.sv
rtl/ring/sst_walk_epoch.sv
dv/unit/epoch/tb_epoch.sv
