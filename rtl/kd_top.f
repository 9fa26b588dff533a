rtl/pkg/kd_pkg.sv
rtl/pkg/kd_ctl_pkg.sv
rtl/pkg/kd_proc_pkg.sv
rtl/pkg/kd_net_pkg.sv
rtl/pkg/kd_mbist_pkg.sv
rtl/pkg/kd_fuse_pkg.sv
rtl/pkg/kd_ict_pkg.sv
rtl/pkg/kd_sched_pkg.sv
rtl/common/kd_sync.sv
rtl/common/kd_rst_sync.sv
rtl/common/kd_fifo.sv
rtl/common/kd_skid.sv
rtl/common/kd_ram_1p.sv
rtl/common/kd_ram_1r1w.sv
rtl/tap/kd_tap.sv
rtl/tap/kd_tap_bridge.sv
rtl/regbus/kd_regbus.sv
rtl/regbus/kd_apb_slave.sv
rtl/regbus/kd_glb_regs.sv
rtl/proc/kd_proc_top.sv
rtl/proc/kd_proc_core.sv
rtl/proc/kd_proc_datapath.sv
rtl/proc/kd_proc_io.sv
rtl/proc/kd_proc_stack.sv
rtl/proc/kd_proc_regs.sv
rtl/proc/kd_proc_shift.sv
rtl/proc/kd_proc_stream.sv
rtl/proc/kd_proc_xtap.sv
rtl/proc/kd_proc_chain.sv
rtl/net/kd_net_hub.sv
rtl/net/kd_pfetch.sv
rtl/net/kd_pfetch_unpack.sv
rtl/net/kd_net_root.sv
rtl/net/kd_rsp_sink.sv
rtl/mbist/kd_mbist_ctrl.sv
rtl/mbist/kd_mbist_ctrl_seq.sv
rtl/mbist/kd_mbist_ctrl_regs.sv
rtl/mbist/kd_mbist_ctrl_verdict.sv
rtl/mbist/kd_mbist_ctrl_log.sv
rtl/mbist/kd_mbist_ctrl_rb.sv
rtl/fuse/kd_fuse_ctrl.sv
rtl/fuse/kd_fuse_boot.sv
rtl/fuse/kd_fuse_prog.sv
rtl/fuse/kd_fuse_port.sv
rtl/ict/kd_ict.sv
rtl/ict/kd_ict_codegen.sv
rtl/ict/kd_ict_lanes.sv
rtl/ict/kd_ict_regs.sv
rtl/ict/kd_ict_seq.sv
rtl/ict/kd_ict_table.sv
rtl/sched/kd_bist_sched_regs.sv
rtl/sched/kd_bist_sched_jobs.sv
rtl/sched/kd_bist_sched_timer.sv
rtl/sched/kd_bist_sched_admit.sv
rtl/sched/kd_bist_sched_pkt.sv
rtl/sched/kd_bist_sched.sv
rtl/top/kd_top.sv
