rtl/pkg/kd_pkg.sv
rtl/pkg/kd_ep_pkg.sv
rtl/common/kd_sync.sv
rtl/common/kd_rst_sync.sv
rtl/common/kd_fifo.sv
rtl/common/kd_skid.sv
rtl/common/kd_link_rx.sv
rtl/ep/kd_scan_ep_bitbuf.sv
rtl/ep/kd_scan_ep_cfg.sv
rtl/ep/kd_scan_ep_parse.sv
rtl/ep/kd_scan_ep_seq.sv
rtl/ep/kd_scan_ep_decomp.sv
rtl/ep/kd_scan_ep_compact.sv
rtl/ep/kd_scan_ep_cmp.sv
rtl/ep/kd_scan_ep_misr.sv
rtl/ep/kd_scan_ep_lbist.sv
rtl/ep/kd_scan_ep_log.sv
rtl/ep/kd_scan_ep_ring.sv
rtl/ep/kd_scan_ep.sv
