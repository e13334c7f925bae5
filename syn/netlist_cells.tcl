# =============================================================================
# netlist_cells.tcl : netlist with each cell expanded to its Liberty function
# =============================================================================

yosys -import

set libs   $::env(NETLIST_LIBS)
set macros $::env(NETLIST_MACRO_LIBS)

# Standard cells are read with their functions and flops, macros as boxes
foreach lib $libs {
  read_liberty -ignore_miss_func $lib
}
read_liberty -lib {*}$macros

read_verilog $::env(NETLIST_IN)
hierarchy -check -top sst_top_netlist
flatten
opt_clean -purge

tee -o $::env(NETLIST_OUT).stat stat
write_verilog -noattr $::env(NETLIST_OUT)
