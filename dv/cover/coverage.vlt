`verilator_config
// Only the shipped RTL is measured. The testbenches, the reference model, the
// bound checkers and these cover modules are left uninstrumented.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_checker.sv"
