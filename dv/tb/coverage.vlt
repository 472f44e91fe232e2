`verilator_config
// Coverage build only (make coverage).

// The figures count the RTL, so the testbench, the RAM model and the bound
// checkers get no coverage points.
coverage_off -file "dv/*"
coverage_off -file "rtl/sva/*"

// These two files hold only functions that compute localparams at elaboration
// (listed with their reason in dv/coverage_exclusions.txt). Verilator still
// declares their points in every instance, about 30,000 of them, which only
// made the build larger.
coverage_off -file "rtl/include/cpn_secded.vh"
coverage_off -file "rtl/include/cpn_cbuf_map.vh"
