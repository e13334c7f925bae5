+incdir+dv/tb
dv/ref/sst_ref_pkg.sv
dv/tb/sst_tb_pkg.sv
dv/tb/sst_tb_axi_mem.sv
dv/tb/sst_tb_lookup_port.sv
dv/tb/sst_tb_fence_port.sv
dv/tb/sst_tb_apb_port.sv
dv/tb/sst_tb_tests.sv
dv/tb/tb_top.sv
dv/tb/sst_tb_regs_dpi.c
