rtl/pkg/sst_pkg.sv
rtl/common/sst_reset_sync.sv
rtl/common/sst_rr_arbiter.sv
rtl/common/sst_fifo.sv
rtl/common/sst_ram_1r1w_model.sv
rtl/common/sst_ram_1r1w.sv
rtl/top/sst_top.sv
