rtl/pkg/sst_pkg.sv
rtl/common/sst_fifo.sv
rtl/regs/sst_regs.sv
rtl/regs/sst_regs_checker.sv
dv/unit/regs/tb_regs_env.sv
dv/unit/regs/tb_regs.sv
