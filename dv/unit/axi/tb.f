rtl/pkg/sst_pkg.sv
rtl/common/sst_fifo.sv
rtl/common/sst_rr_arbiter.sv
rtl/axi/sst_axi_port.sv
rtl/axi/sst_axi_port_checker.sv
dv/unit/axi/tb_axi_env.sv
dv/unit/axi/tb_axi.sv
