rtl/pkg/sst_pkg.sv
rtl/common/sst_rr_arbiter.sv
rtl/common/sst_fifo.sv
dv/unit/common/tb_common_arbiter.sv
dv/unit/common/tb_common_fifo.sv
dv/unit/common/tb_common.sv
