# =============================================================================
# gls.mk : gate-level simulation of the synthesized netlists
# =============================================================================
# Outside CI. Netlists come from `make synth` (kd_top) and `make pnr` (units);
# a missing netlist fails its test.

GLS_DIR      := $(BUILD)/gls
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(foreach lib,AO INVBUF OA SEQ SIMPLE,$(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_$(lib)_RVT_TT_*.v))
GLS_VCELLS    = $(foreach lib,AO INVBUF OA SIMPLE,$(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_$(lib)_RVT_TT_*.v)) \
                dv/gls/kd_gls_asap7_seq.v
GLS_MACROS   := dv/gls/fakeram7_2048x39.v dv/gls/fakeregfile_128x64.v
GLS_SEEDS    ?= 1 2
GLS_PNR_RES   = $(BUILD)/pnr/orfs/results/asap7
GLS_TOP_NET   = $(BUILD)/synth/orfs/results/asap7/kd_top/base/1_2_yosys.v
GLS_VFLAGS   := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                -Wno-style -Wno-SPECIFYIGN -Wno-MULTIDRIVEN --x-assign unique --x-initial unique

# Unit runs: bench top, bench files, tests, plusargs per test ($$t) and seed ($$s)
GLS_UNITS ?= kd_net_router kd_scan_ep kd_scan_ep-lbist kd_proc_top kd_mbist_ctrl kd_ict kd_net_hub \
             kd_bist_sched kd_fuse_ctrl kd_regbus kd_glb_regs kd_tap_bridge \
             kd_mem_collar-4096x72 kd_mem_collar-16384x144
GLS_BENCH_kd_net_router := tb_kd_net_router
GLS_FILES_kd_net_router := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ep_pkg.sv dv/unit/far/tb_far_pkg.sv \
                           dv/unit/far/tb_kd_net_router.sv
GLS_ARGS_kd_net_router  := +router_id=1
GLS_BENCH_kd_scan_ep    := tb_kd_scan_ep
GLS_FILES_kd_scan_ep    := -Idv/unit/far rtl/pkg/kd_pkg.sv rtl/pkg/kd_ep_pkg.sv \
                           dv/unit/far/tb_far_pkg.sv dv/ref/kd_comp_ref_pkg.sv \
                           dv/unit/far/tb_far_core.sv dv/unit/far/tb_kd_scan_ep.sv
GLS_ARGS_kd_scan_ep     :=
# The logic BIST bench on the same netlist
GLS_RUN_kd_scan_ep-lbist   := kd_scan_ep
GLS_BENCH_kd_scan_ep-lbist := tb_kd_scan_ep_lbist
GLS_FILES_kd_scan_ep-lbist := -Idv/unit/far rtl/pkg/kd_pkg.sv rtl/pkg/kd_ep_pkg.sv \
                              dv/unit/far/tb_far_pkg.sv dv/ref/kd_comp_ref_pkg.sv \
                              dv/ref/kd_lbist_ref_pkg.sv dv/unit/far/tb_far_core.sv \
                              dv/unit/far/tb_kd_scan_ep_lbist.sv
GLS_TESTS_kd_scan_ep-lbist := lbist_config lbist_sig lbist_busy lbist_read lbist_stop lbist_lock \
                              lbist_reset lbist_logs lbist_detect lbist_unknown
GLS_ARGS_kd_scan_ep-lbist  := +test=$$t +quick=1
GLS_BENCH_kd_proc_top   := kd_proc_tb
GLS_FILES_kd_proc_top   := -Idv/unit/proc rtl/pkg/kd_pkg.sv rtl/pkg/kd_proc_pkg.sv \
                           dv/unit/proc/kd_proc_asm_pkg.sv dv/unit/proc/kd_proc_tb_tapdev.sv \
                           dv/unit/proc/kd_proc_tb_chain.sv dv/unit/proc/kd_proc_tb.sv
GLS_TESTS_kd_proc_top   := flow pc_overflow chain net ext_div8 abort_send abort_chunk
GLS_ARGS_kd_proc_top    := +TEST=$$t +SEED=$$s

# The collars stay RTL around the controller netlist
GLS_BENCH_kd_mbist_ctrl := kd_mbist_tb
GLS_FILES_kd_mbist_ctrl := rtl/pkg/kd_pkg.sv rtl/pkg/kd_mbist_pkg.sv rtl/pkg/kd_ra_pkg.sv \
                           $(sort $(wildcard rtl/common/*.sv)) $(sort $(wildcard rtl/mbist/kd_ra*.sv)) \
                           rtl/mbist/kd_collar_rb.sv rtl/mbist/kd_collar_repair.sv \
                           rtl/mbist/kd_mem_collar.sv dv/unit/mbist/kd_mbist_tb_pkg.sv \
                           dv/unit/mbist/kd_sram_model.sv dv/unit/mbist/kd_collar_slot.sv \
                           dv/unit/mbist/kd_mbist_tb.sv
GLS_TESTS_kd_mbist_ctrl := marchc repair regs memsel memsel_sched memsel_repair sched_ready sched_end \
                           sched_own sched_collide
GLS_ARGS_kd_mbist_ctrl  := +TEST=$$t +SEED=$$s

# The collar layouts run in the March bench's layout build. Every collar of
# the layout's geometry, taken from its PNR_ALL entry, is the netlist, renamed
# to kd_mem_collar_gate, and the controller and the other collars are RTL.
GLS_COLLAR_FILES = +define+KD_MBIST_LAYOUT +define+KD_GLS_COLLAR \
                   $(addprefix +define+KD_GLS_COLLAR_,$(subst $(comma), ,$(lastword \
                     $(subst :, ,$(filter $(1):%,$(PNR_ALL)))))) \
                   $(MBIST_RTL) dv/unit/mbist/kd_mbist_tb_pkg.sv dv/unit/mbist/kd_sram_model.sv \
                   dv/unit/mbist/kd_collar_slot.sv dv/unit/mbist/kd_mbist_tb.sv
GLS_COLLAR_TESTS = marchc march_a march_y march_col march_col_runs repair final_pass spare_joint \
                   unrep_joint clear_soft_retire verdict_late lock regs reset random memsel \
                   memsel_sched memsel_repair memsel_zero sched_end sched_own sched_collide \
                   full_depth odd_depth
GLS_COLLAR_SED   = s/^module kd_mem_collar(/module kd_mem_collar_gate(/

GLS_BENCH_kd_mem_collar-4096x72   := kd_mbist_tb
GLS_FILES_kd_mem_collar-4096x72    = $(call GLS_COLLAR_FILES,kd_mem_collar-4096x72)
GLS_TESTS_kd_mem_collar-4096x72    = $(GLS_COLLAR_TESTS)
GLS_ARGS_kd_mem_collar-4096x72    := +TEST=$$t +SEED=$$s
GLS_SED_kd_mem_collar-4096x72      = $(GLS_COLLAR_SED)
GLS_BENCH_kd_mem_collar-16384x144 := kd_mbist_tb
GLS_FILES_kd_mem_collar-16384x144  = $(call GLS_COLLAR_FILES,kd_mem_collar-16384x144)
GLS_TESTS_kd_mem_collar-16384x144  = $(GLS_COLLAR_TESTS)
GLS_ARGS_kd_mem_collar-16384x144  := +TEST=$$t +SEED=$$s
GLS_SED_kd_mem_collar-16384x144    = $(GLS_COLLAR_SED)

# The random and target tests take a few cases each at gate level. The bench
# is built unoptimized, as in ict.mk: at -Os its build took about 14 minutes,
# at -O0 under 3.
GLS_ICT_CASES          ?= 20
GLS_BENCH_kd_ict        := kd_ict_tb
GLS_FILES_kd_ict        := -Idv/unit/ict rtl/pkg/kd_pkg.sv rtl/pkg/kd_ict_pkg.sv \
                           dv/unit/ict/kd_ict_ref_pkg.sv dv/unit/ict/kd_ict_d2d_model.sv \
                           dv/unit/ict/kd_ict_reg_bfm.sv dv/unit/ict/kd_ict_tb.sv
GLS_TESTS_kd_ict        := thesis regs directed spare unrep toomany abort reset reset_first \
                           random perf sched_port sched_own abort_cmp toomany_last
GLS_ARGS_kd_ict         := +TEST=$$t +SEED=$$s +CASES=$(GLS_ICT_CASES)
GLS_OPT_kd_ict          := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# The hub bench reaches the fetch and root through their ports and the
# FETCH and NET registers only
GLS_BENCH_kd_net_hub    := tb_kd_net_hub
GLS_FILES_kd_net_hub    := rtl/pkg/kd_pkg.sv rtl/pkg/kd_net_pkg.sv dv/unit/hub/tb_hub_pkg.sv \
                           dv/unit/hub/tb_hub_axi_slave.sv dv/unit/hub/tb_hub_router_sink.sv \
                           dv/unit/hub/tb_kd_net_hub.sv
GLS_TESTS_kd_net_hub    := regs fetch order mask error format lock sink rsp_bad_count rsp_len_wrap \
                           reset perf
GLS_ARGS_kd_net_hub     := +TEST=$$t +SEED=$$s

# The scheduler bench steps its reference model on the ports every cycle and
# reads the scheduler's state through its registers only. MAXCYC stops a hung
# run after 2,000,000 cycles, about four times the longest random run,
# because the bench's own limit of 400,000,000 would take hours here.
GLS_SCHED_BATCHES        ?= 100
GLS_BENCH_kd_bist_sched  := kd_sched_tb
GLS_FILES_kd_bist_sched  := -Idv/unit/sched rtl/pkg/kd_pkg.sv dv/ref/kd_sched_ref_pkg.sv \
                            dv/unit/sched/kd_sched_eng_model.sv dv/unit/sched/kd_sched_net_model.sv \
                            dv/unit/sched/kd_sched_reg_bfm.sv dv/unit/sched/kd_sched_tb.sv
GLS_TESTS_kd_bist_sched  := basic results refuse stagger barrier stop_on_fail lost abort lock reset \
                            regs meet fuse sof_abort_lock release_idle release_held random
GLS_ARGS_kd_bist_sched   := +TEST=$$t +SEED=$$s +BATCHES=$(GLS_SCHED_BATCHES) +MAXCYC=2000000
GLS_OPT_kd_bist_sched    := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# The fuse bench sees the controller at its ports, the eFuse model and the
# collar op buses
GLS_BENCH_kd_fuse_ctrl   := tb_fuse
GLS_FILES_kd_fuse_ctrl   := rtl/pkg/kd_pkg.sv rtl/pkg/kd_fuse_pkg.sv dv/ref/kd_fuse_ref_pkg.sv \
                            dv/models/kd_efuse_model.sv dv/unit/fuse/tb_fuse.sv
GLS_TESTS_kd_fuse_ctrl   := boot_apply boot_crc lifecycle program lc_lock lc_lock_fail regs \
                            prog_block prog_block_crc boot_overrun prog_changed prog_void boot_void \
                            status_poll reset_recover
GLS_ARGS_kd_fuse_ctrl    := +test=$$t

# The register bus bench takes one netlist at a time, with the APB slave and
# the other of the two units in RTL
GLS_CTL_RTL              := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/kd_sync.sv \
                            rtl/common/kd_rst_sync.sv rtl/regbus/kd_apb_slave.sv
GLS_BENCH_kd_regbus      := tb_kd_regbus
GLS_FILES_kd_regbus      := $(GLS_CTL_RTL) rtl/regbus/kd_glb_regs.sv dv/unit/ctl/tb_kd_regbus.sv
GLS_BENCH_kd_glb_regs    := tb_kd_regbus
GLS_FILES_kd_glb_regs    := $(GLS_CTL_RTL) rtl/regbus/kd_regbus.sv dv/unit/ctl/tb_kd_regbus.sv

# The TAP bench likewise with the bridge as the netlist. It reads the TAP's
# state and instruction registers by name, so the TAP itself stays RTL here
# and is simulated at gate level only inside the kd_top netlist.
GLS_CTL_BUS              := rtl/regbus/kd_regbus.sv rtl/regbus/kd_glb_regs.sv
GLS_BENCH_kd_tap_bridge  := tb_kd_tap
GLS_FILES_kd_tap_bridge  := $(GLS_CTL_RTL) $(GLS_CTL_BUS) rtl/tap/kd_tap.sv dv/unit/ctl/tb_kd_tap.sv

# kd_top under JTAG, APB and processor traffic
GLS_TOP_SRC  := rtl/pkg/kd_pkg.sv rtl/pkg/kd_proc_pkg.sv dv/tb/kd_asm_pkg.sv dv/tb/kd_apb_bfm.sv \
                dv/gls/kd_gls_top.sv

.PHONY: gls gls-xcheck gls-top gls-units

# Every target runs, and gls fails if one of them failed
gls:
	@status=0; for target in gls-xcheck gls-top gls-units; do \
	  $(MAKE) --no-print-directory $$target || status=1; done; exit $$status

# Verdict of one run from $$rc and $$log. A nonzero exit, a FAIL, ERROR,
# %Error or %Fatal line, or no PASS line sets status to 1, with a FAIL line
# where the log has none.
gls_verdict = \
	if [ $$rc -ne 0 ]; then echo "FAIL $(1): simulator exit $$rc"; status=1; \
	elif grep -qE '^FAIL' $$log; then status=1; \
	elif grep -qE '^ERROR|%(Error|Fatal)' $$log; then echo "FAIL $(1): errors in $$log"; status=1; \
	elif ! grep -qE '^PASS' $$log; then echo "FAIL $(1): no result"; status=1; fi

# -----------------------------------------------------------------------------
# kd_top from X in Icarus
# -----------------------------------------------------------------------------
gls-xcheck:
	@mkdir -p $(GLS_DIR)
	@if [ ! -f $(GLS_TOP_NET) ]; then echo "FAIL gls_xcheck: no netlist, run make synth"; exit 1; fi; \
	if ! iverilog -g2012 -o $(GLS_DIR)/xcheck.vvp -s kd_gls_xcheck rtl/pkg/kd_pkg.sv \
	     dv/gls/kd_gls_xcheck.sv $(GLS_TOP_NET) $(GLS_MACROS) $(GLS_CELLS) \
	     > $(GLS_DIR)/xcheck_build.log 2>&1; then \
	  grep -v "sorry: ifnone" $(GLS_DIR)/xcheck_build.log | head -20; echo "FAIL gls_xcheck: build"; exit 1; fi; \
	status=0; \
	for s in $(GLS_SEEDS); do \
	  log=$(GLS_DIR)/xcheck_$$s.log; \
	  vvp -n $(GLS_DIR)/xcheck.vvp +seed=$$s > $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)" $$log | head -12; \
	  $(call gls_verdict,gls_xcheck seed=$$s); \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# kd_top netlist under a top-level test in Icarus
# -----------------------------------------------------------------------------
# Icarus, because Verilator spends over 25 minutes and 10 GB in its front end
# on the flat netlist before it writes any C++.
gls-top:
	@mkdir -p $(GLS_DIR)
	@if [ ! -f $(GLS_TOP_NET) ]; then echo "FAIL gls_top: no netlist, run make synth"; exit 1; fi; \
	if ! iverilog -g2012 -o $(GLS_DIR)/top.vvp -s kd_gls_top $(GLS_TOP_SRC) $(GLS_TOP_NET) \
	     $(GLS_MACROS) $(GLS_CELLS) > $(GLS_DIR)/top_build.log 2>&1; then \
	  grep -v "sorry: ifnone" $(GLS_DIR)/top_build.log | head -20; echo "FAIL gls_top: build"; exit 1; fi; \
	status=0; \
	for s in $(GLS_SEEDS); do \
	  log=$(GLS_DIR)/top_$$s.log; \
	  vvp -n $(GLS_DIR)/top.vvp +seed=$$s > $$log 2>&1; rc=$$?; \
	  grep -E "^ERROR" $$log | head -10; \
	  grep -E "^(PASS|FAIL)" $$log | tail -1; \
	  $(call gls_verdict,gls_top seed=$$s); \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Laid-out units under their own benches
# -----------------------------------------------------------------------------
gls-units:
	@mkdir -p $(GLS_DIR)
	@status=0; \
	$(foreach u,$(GLS_UNITS), \
	  net=$(GLS_PNR_RES)/$(or $(GLS_RUN_$(u)),$(u))/base/1_2_yosys.v; \
	  if [ ! -f $$net ]; then echo "FAIL gls_$(u): no netlist, run make pnr PNR_RUNS=$(filter $(or $(GLS_RUN_$(u)),$(u)):%,$(PNR_ALL))"; status=1; \
	  $(if $(GLS_SED_$(u)),elif ! { mkdir -p $(GLS_DIR)/$(u) && \
	       sed -e '$(GLS_SED_$(u))' $$net > $(GLS_DIR)/$(u)/netlist.v && net=$(GLS_DIR)/$(u)/netlist.v; }; then \
	    echo "FAIL gls_$(u): netlist copy"; status=1;) \
	  elif ! $(VERILATOR) $(GLS_VFLAGS) $(GLS_OPT_$(u)) --top-module $(GLS_BENCH_$(u)) \
	       -Mdir $(GLS_DIR)/$(u) $(GLS_FILES_$(u)) $$net $(GLS_MACROS) $(GLS_VCELLS) \
	       > $(GLS_DIR)/$(u)_build.log 2>&1; then \
	    tail -20 $(GLS_DIR)/$(u)_build.log; echo "FAIL gls_$(u): build"; status=1; \
	  else for t in $(or $(GLS_TESTS_$(u)),''); do for s in $(GLS_SEEDS); do \
	    run="gls_$(u)$${t:+ $$t} seed=$$s"; log=$(GLS_DIR)/$(u)$${t:+_$$t}_$$s.log; t0=$$(date +%s); \
	    $(GLS_DIR)/$(u)/V$(GLS_BENCH_$(u)) +seed=$$s +verilator+seed+$$s $(GLS_ARGS_$(u)) > $$log 2>&1; \
	    rc=$$?; secs=$$(( $$(date +%s) - t0 )); res=$$(grep -E '^(PASS|FAIL)' $$log | tail -1); \
	    bad=$$(grep -m1 -E '^(FAIL|ERROR)|%(Error|Fatal)' $$log); \
	    if [ $$rc -eq 0 ] && [ -z "$$bad" ] && [ "$${res%% *}" = PASS ]; then \
	      echo "PASS $$run: $${res#* } ($$secs s)"; \
	    else echo "FAIL $$run: $${bad:-$${res:-no result}}, exit $$rc ($$secs s)"; status=1; fi; \
	  done; done; fi;) \
	exit $$status
