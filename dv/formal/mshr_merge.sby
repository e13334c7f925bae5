[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang sst_pkg.sv sst_l2_pkg.sv sst_rr_arbiter.sv sst_l2_mshr.sv sst_l2_mshr_formal.sv --top sst_l2_mshr_formal
prep -flatten -top sst_l2_mshr_formal
opt_clean -purge
memory_map
opt -fast -purge

[files]
rtl/pkg/sst_pkg.sv
rtl/l2/sst_l2_pkg.sv
rtl/common/sst_rr_arbiter.sv
rtl/l2/sst_l2_mshr.sv
dv/formal/sst_l2_mshr_formal.sv
