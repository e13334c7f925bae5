rtl/pkg/sst_pkg.sv
dv/ref/sst_ref_pkg.sv
dv/unit/ref/tb_ref.sv
