`verilator_config
// =============================================================================
// kd_cov.vlt : coverage off in testbench code
// =============================================================================

// Counters in bench code would only lengthen the build, as the report reads
// rtl/ and the cover points
coverage_off -file "dv/unit/*"
coverage_off -file "dv/tb*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/ref/*"
coverage_off -file "dv/models/*"
coverage_off -file "dv/openocd/*"
