[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang sst_pkg.sv sst_shootdown_ring.sv sst_shootdown_ring_formal_env.sv sst_shootdown_ring_bound_formal.sv --top sst_shootdown_ring_bound_formal -G N_CORES=4 -G N_SLICES=4 -G HOME_WAIT=4
prep -flatten -top sst_shootdown_ring_bound_formal
opt_clean -purge
memory_map
opt -fast -purge

[files]
rtl/pkg/sst_pkg.sv
rtl/ring/sst_shootdown_ring.sv
dv/formal/sst_shootdown_ring_formal_env.sv
dv/formal/sst_shootdown_ring_bound_formal.sv
