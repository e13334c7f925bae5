rtl/pkg/sst_pkg.sv
rtl/common/sst_ram_macro_128x64.sv
rtl/common/sst_ram_macro_64x64.sv
rtl/common/sst_ram_macro_32x46.sv
dv/netlist/sst_top_gate.sv
