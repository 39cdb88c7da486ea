`verilator_config
// Line and branch coverage is counted for the RTL only, so the testbenches are left uninstrumented
coverage_off -file "dv/*"
