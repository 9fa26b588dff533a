`verilator_config
// =============================================================================
// kd_cov_sched_top.vlt : collar coverage off in the scheduler bench
// =============================================================================

// The March unit bench measures the collar RTL. Counters in the 128 collars
// of this bench would only add to the largest coverage build of CI.
coverage_off -file "rtl/mbist/kd_mem_collar.sv"
coverage_off -file "rtl/mbist/kd_collar_rb.sv"
coverage_off -file "rtl/mbist/kd_collar_repair.sv"
coverage_off -file "rtl/mbist/kd_ra*.sv"
coverage_off -file "rtl/pkg/kd_ra_pkg.sv"
