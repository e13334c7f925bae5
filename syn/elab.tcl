# =============================================================================
# elab.tcl : Yosys elaboration check of one build
# =============================================================================

# read_slang defines SYNTHESIS, so the RAM wrapper takes its macro path and
# the macro models are read with the design.
yosys read_slang {*}[lsort [glob rtl/common/sst_ram_macro_*.sv]] -f rtl/sst.f --top sst_top \
  {*}$::env(ELAB_PARAMS)
yosys hierarchy -check -top sst_top
yosys proc

# no latch may be inferred anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# undriven, multiply driven and combinational loops
yosys check -assert

# The interrupt goes to a synchronizing controller, so it must leave a flop
yosys opt_clean
yosys select -assert-count 1 sst_top/w:fault_irq %ci2 t:*dff %i
