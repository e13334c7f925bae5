# =============================================================================
# elab.tcl : Yosys elaboration check of the default build
# =============================================================================

yosys read_slang -f rtl/sst.f --top sst_top -G N_CORES=16 -G N_SLICES=4 -G N_WALKERS=8
yosys hierarchy -check -top sst_top
yosys proc

# no latch may be inferred anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# undriven, multiply driven and combinational loops
yosys check -assert
