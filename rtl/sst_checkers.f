rtl/l2/sst_l2_slice_checker.sv
