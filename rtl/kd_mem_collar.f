rtl/pkg/kd_pkg.sv
rtl/pkg/kd_mbist_pkg.sv
rtl/pkg/kd_ra_pkg.sv
rtl/common/kd_sync.sv
rtl/common/kd_rst_sync.sv
rtl/common/kd_fifo.sv
rtl/common/kd_skid.sv
rtl/common/kd_ram_1p.sv
rtl/common/kd_ram_1r1w.sv
rtl/mbist/kd_ra_bitlist.sv
rtl/mbist/kd_ra_alloc.sv
rtl/mbist/kd_ra.sv
rtl/mbist/kd_collar_rb.sv
rtl/mbist/kd_collar_repair.sv
rtl/mbist/kd_mem_collar.sv
