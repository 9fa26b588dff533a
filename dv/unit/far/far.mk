# =============================================================================
# far.mk : unit tests of kd_net_router and kd_scan_ep
# =============================================================================

FAR_BUILD   := $(BUILD)/far
FAR_SEEDS   ?= 1 2
# Every endpoint bench's initial process is one coroutine of about 12 MB of
# C++, which gcc compiles in about 50 s at -O0 and six minutes at -O1,
# while the CI cases run for seconds. Long runs such as lbist-detect or
# comp-detect can take FAR_OPT=-O1 in a BUILD of their own.
FAR_OPT     ?= -O0
FAR_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
               -CFLAGS $(if $(filter 1,$(LIGHT)),-O0,$(FAR_OPT)) --x-assign unique --x-initial unique \
               $(KD_VFLAGS)
FAR_PKG     := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ep_pkg.sv
FAR_COMMON  := rtl/common/kd_sync.sv rtl/common/kd_rst_sync.sv rtl/common/kd_fifo.sv \
               rtl/common/kd_skid.sv rtl/common/kd_link_rx.sv
FAR_EP_RTL  := $(filter rtl/ep/%,$(shell cat rtl/kd_scan_ep.f))
FAR_RT_RTL  := rtl/net/kd_net_router.sv
FAR_TB_PKG  := dv/unit/far/tb_far_pkg.sv
FAR_EP_TB   := dv/unit/far/tb_far_pkg.sv dv/ref/kd_comp_ref_pkg.sv dv/unit/far/tb_far_core.sv
FAR_EP_INC  := dv/unit/far/tb_kd_scan_ep_harness.svh

FAR_ROUTER_BIN := $(FAR_BUILD)/router/Vtb_kd_net_router
FAR_ROUTER_IDS ?= 0 1 2 3
FAR_EP_BIN     := $(FAR_BUILD)/ep/Vtb_kd_scan_ep
FAR_COMP_BIN   := $(FAR_BUILD)/ep_comp/Vtb_kd_scan_ep_comp
FAR_COMP_TESTS ?= comp_config comp_payload comp_gen comp_logs comp_detect comp_unknown \
                  comp_abort comp_uncomp comp_mix

FAR_LBIST_BIN   := $(FAR_BUILD)/ep_lbist/Vtb_kd_scan_ep_lbist
FAR_LBIST_REF   := $(FAR_BUILD)/lbist_ref/Vtb_kd_lbist_ref
FAR_LBIST_PKG   := dv/ref/kd_lbist_ref_pkg.sv
FAR_LBIST_ARGS  ?=
FAR_LBIST_TESTS ?= lbist_config lbist_sig lbist_busy lbist_read lbist_stop lbist_lock \
                   lbist_reset lbist_logs lbist_detect lbist_unknown

# Second build of the endpoint bench with a narrow fail count, so that the
# count can saturate
FAR_SAT_BIN    := $(FAR_BUILD)/ep_sat/Vtb_kd_scan_ep
FAR_SAT_W      ?= 6

# One case: command with plusargs, log name, result name, coverage data name
far_case = $(1) $(call kd_cov_run,$(strip $(4))) > $(FAR_BUILD)/$(strip $(2)).log 2>&1; \
	  if grep -q "^PASS" $(FAR_BUILD)/$(strip $(2)).log; then echo "PASS $(strip $(3))"; \
	  else grep -E "^(FAIL|ERROR)" $(FAR_BUILD)/$(strip $(2)).log | head -5; echo "FAIL $(strip $(3))"; fi

# One endpoint bench build: folder, top module, extra Verilator options
far_ep_build = $(VERILATOR) $(FAR_VFLAGS) -Idv/unit/far $(3) --Mdir $(FAR_BUILD)/$(1) \
	  --top-module $(2) $(filter-out %.svh,$^) \
	  > $(FAR_BUILD)/build_$(1).log 2>&1 || { tail -30 $(FAR_BUILD)/build_$(1).log; exit 1; }

.PHONY: test-far test-router test-ep test-ep-sat test-ep-comp
.PHONY: test-ep-lbist lbist-ref lbist-sig lbist-detect lbist-unknown lbist-ci

test-far: test-router test-ep test-ep-sat test-ep-comp

test-router: $(FAR_ROUTER_BIN)
	@for s in $(FAR_SEEDS); do for id in $(FAR_ROUTER_IDS); do \
	  $(call far_case,$(FAR_ROUTER_BIN) +seed=$$s +router_id=$$id +verilator+seed+$$s, \
	    router_$${s}_$$id,router seed=$$s id=$$id,far-router-$$s-$$id); \
	done; done

test-ep: $(FAR_EP_BIN)
	@for s in $(FAR_SEEDS); do \
	  $(call far_case,$(FAR_EP_BIN) +seed=$$s +verilator+seed+$$s,ep_$$s,endpoint seed=$$s,far-ep-$$s); \
	done

test-ep-sat: $(FAR_SAT_BIN)
	@for s in $(FAR_SEEDS); do \
	  $(call far_case,$(FAR_SAT_BIN) +seed=$$s +test=fail_sat +verilator+seed+$$s, \
	    ep_sat_$$s,fail_sat seed=$$s,far-ep-sat-$$s); \
	done

# Compressed-mode cases, a short run of each
test-ep-comp: $(FAR_COMP_BIN)
	@for s in $(FAR_SEEDS); do for t in $(FAR_COMP_TESTS); do \
	  $(call far_case,$(FAR_COMP_BIN) +seed=$$s +test=$$t +quick=1 +verilator+seed+$$s, \
	    $${t}_$$s,$$t seed=$$s,far-ep-$$t-$$s); \
	done; done

$(FAR_ROUTER_BIN): $(FAR_PKG) $(FAR_COMMON) $(FAR_RT_RTL) $(FAR_TB_PKG) dv/unit/far/tb_kd_net_router.sv
	@mkdir -p $(FAR_BUILD)
	$(VERILATOR) $(FAR_VFLAGS) --Mdir $(FAR_BUILD)/router --top-module tb_kd_net_router $^ \
	  > $(FAR_BUILD)/build_router.log 2>&1 || { tail -30 $(FAR_BUILD)/build_router.log; exit 1; }

$(FAR_EP_BIN): $(FAR_PKG) $(FAR_COMMON) $(FAR_EP_RTL) $(FAR_EP_TB) dv/unit/far/tb_kd_scan_ep.sv \
               $(call kd_cov_src,kd_cov_ep.sv kd_cov_ep_lbist.sv) $(FAR_EP_INC)
	@mkdir -p $(FAR_BUILD)
	$(call far_ep_build,ep,tb_kd_scan_ep)

# The saturation case runs a few thousand cycles, so its own build of the
# bench is compiled without optimization
$(FAR_SAT_BIN): $(FAR_PKG) $(FAR_COMMON) $(FAR_EP_RTL) $(FAR_EP_TB) dv/unit/far/tb_kd_scan_ep.sv \
                $(call kd_cov_src,kd_cov_ep.sv kd_cov_ep_lbist.sv) $(FAR_EP_INC)
	@mkdir -p $(FAR_BUILD)
	$(call far_ep_build,ep_sat,tb_kd_scan_ep,+define+KD_FAIL_COUNT_W=$(FAR_SAT_W) \
	  -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")

$(FAR_COMP_BIN): $(FAR_PKG) $(FAR_COMMON) $(FAR_EP_RTL) $(FAR_EP_TB) dv/unit/far/tb_kd_scan_ep_comp.sv \
                 $(call kd_cov_src,kd_cov_ep.sv kd_cov_ep_lbist.sv kd_cov_ep_unknown.sv) $(FAR_EP_INC)
	@mkdir -p $(FAR_BUILD)
	$(call far_ep_build,ep_comp,tb_kd_scan_ep_comp)

# -----------------------------------------------------------------------------
# Logic BIST
# -----------------------------------------------------------------------------
# The reference model alone on the worked example
lbist-ref: $(FAR_LBIST_REF)
	@$(call far_case,$(FAR_LBIST_REF) +seed=1 +verilator+seed+1,lbist_ref,lbist-ref,far-lbist-ref)

$(FAR_LBIST_REF): dv/ref/kd_comp_ref_pkg.sv $(FAR_LBIST_PKG) dv/unit/far/tb_kd_lbist_ref.sv
	@mkdir -p $(FAR_BUILD)
	$(VERILATOR) $(FAR_VFLAGS) --Mdir $(FAR_BUILD)/lbist_ref --top-module tb_kd_lbist_ref $^ \
	  > $(FAR_BUILD)/build_lbist_ref.log 2>&1 || { tail -30 $(FAR_BUILD)/build_lbist_ref.log; exit 1; }
	@touch $@

# Every case on every seed, then the three targets and a seeded subset
far_lbist_runs = for s in $(FAR_SEEDS); do for t in $(1); do \
	  $(call far_case,$(FAR_LBIST_BIN) +seed=$$s +test=$$t $(2) +verilator+seed+$$s, \
	    $${t}_$$s,$$t seed=$$s,far-ep-$$t-$$s); \
	  grep -hE "^(SIG|DETECT|UNKNOWN|LATENCY) " $(FAR_BUILD)/$${t}_$$s.log; \
	done; done

test-ep-lbist: $(FAR_LBIST_BIN)
	@$(call far_lbist_runs,$(FAR_LBIST_TESTS),$(FAR_LBIST_ARGS))

lbist-sig: $(FAR_LBIST_BIN)
	@$(call far_lbist_runs,lbist_sig,)

lbist-detect: $(FAR_LBIST_BIN)
	@$(call far_lbist_runs,lbist_detect,+faults=1000)

lbist-unknown: $(FAR_LBIST_BIN)
	@$(call far_lbist_runs,lbist_unknown,)

# The model on the worked example and every case on one seed, about 8 s
# of simulation after the build. +quick=1 in FAR_LBIST_ARGS shortens each
# case further for local runs and leaves out the longest segments.
lbist-ci: $(FAR_LBIST_REF) $(FAR_LBIST_BIN)
	@$(call far_case,$(FAR_LBIST_REF) +seed=1 +verilator+seed+1,lbist_ref,lbist-ref,far-lbist-ref)
	@$(MAKE) --no-print-directory test-ep-lbist FAR_SEEDS=3

$(FAR_LBIST_BIN): $(FAR_PKG) $(FAR_COMMON) $(FAR_EP_RTL) $(FAR_EP_TB) $(FAR_LBIST_PKG) \
                  dv/unit/far/tb_kd_scan_ep_lbist.sv $(call kd_cov_src,kd_cov_ep.sv kd_cov_ep_lbist.sv) \
                  $(FAR_EP_INC)
	@mkdir -p $(FAR_BUILD)
	$(call far_ep_build,ep_lbist,tb_kd_scan_ep_lbist)
	@touch $@
