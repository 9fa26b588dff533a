rtl/pkg/kd_pkg.sv
rtl/pkg/kd_ep_pkg.sv
rtl/common/kd_sync.sv
rtl/common/kd_rst_sync.sv
rtl/common/kd_fifo.sv
rtl/common/kd_skid.sv
rtl/common/kd_link_rx.sv
rtl/net/kd_net_router.sv
