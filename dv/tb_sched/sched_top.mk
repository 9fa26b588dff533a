# =============================================================================
# sched_top.mk : scheduler tests of the whole quadrant
# =============================================================================
# make test-sched-top [SCHED_TOP_TESTS="name:seed ..."]
# make perf-sched
# make sched-top-long [SCHED_TOP_LONG_SEEDS="..."] [SCHED_TOP_LONG_BATCHES=n]

BUILD          ?= build
VERILATOR      ?= verilator
SCHED_TOP_DIR  ?= $(BUILD)/vschedtop
SCHED_TOP_BIN  := $(SCHED_TOP_DIR)/obj/Vkd_sched_top_tb

SCHED_TOP_RTL  := $(shell cat rtl/kd_top.f) rtl/pkg/kd_ep_pkg.sv rtl/common/kd_link_rx.sv \
                  rtl/net/kd_net_router.sv \
                  $(filter-out rtl/ep/kd_scan_ep.sv,$(sort $(wildcard rtl/ep/*.sv))) \
                  rtl/ep/kd_scan_ep.sv \
                  $(filter-out $(shell cat rtl/kd_top.f),$(shell cat rtl/kd_mem_collar.f))
SCHED_TOP_DV   := dv/ref/kd_ref_pkg.sv dv/ref/kd_comp_ref_pkg.sv dv/ref/kd_lbist_ref_pkg.sv \
                  dv/ref/kd_sched_ref_pkg.sv dv/tb_mem/kd_mem_ref_pkg.sv \
                  dv/tb_scan/kd_scan_ref_pkg.sv dv/tb_ict/kd_a2_ref_pkg.sv \
                  dv/tb/kd_asm_pkg.sv dv/tb/kd_apb_bfm.sv dv/tb/kd_jtag_bfm.sv \
                  dv/tb/kd_quad_harness.sv dv/models/kd_efuse_model.sv \
                  dv/tb_mem/kd_mem_sram.sv dv/tb_mem/kd_mem_slot.sv \
                  dv/tb_scan/kd_axi_mem_bfm.sv dv/tb_scan/kd_scan_core_model.sv \
                  dv/tb_scan/kd_link_throttle.sv dv/tb_ict/kd_d2d_pkg_model.sv \
                  dv/tb_sched/kd_sched_top_tb.sv \
                  $(call kd_cov_src,$(COV_TOP_BINDS) kd_cov_sched.sv)
# The collars count no coverage here, as the March unit bench measures them
SCHED_TOP_COV_VLT := dv/cov/kd_cov_sched_top.vlt
SCHED_TOP_FLAGS := --binary --timing --assert -j 3 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                   -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique \
                   --output-groups 12 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                   -Irtl/top -Idv/tb_sched --top-module kd_sched_top_tb $(KD_VFLAGS) \
                   $(if $(filter 1,$(COVERAGE)),$(SCHED_TOP_COV_VLT)) \
                   $(addprefix -y ,$(sort $(dir $(wildcard rtl/*/*.sv))))

# Name and seed pairs of the CI subset, each a few tens of thousands of cycles
SCHED_TOP_TESTS ?= mixed_proc:1 config_fetch:2 timeout:3 refuse_busy:4 own_block:5 abort:6 \
                   lock:7 reset_func:8 reset_por:9 reset_tap:10 mem_sel:11 lost:12 \
                   schedule:13 failures:14 meet:15 release_next:16 no_hang:17 stop_time:18
SCHED_TOP_BATCHES ?= 4

# Longer random runs outside CI
SCHED_TOP_LONG_SEEDS   ?= 101 102 103 104 105
SCHED_TOP_LONG_BATCHES ?= 30

$(SCHED_TOP_BIN): $(SCHED_TOP_RTL) $(SCHED_TOP_DV) dv/tb_sched/kd_sched_top_tests.svh \
                  $(if $(filter 1,$(COVERAGE)),$(SCHED_TOP_COV_VLT))
	@mkdir -p $(SCHED_TOP_DIR)
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(SCHED_TOP_FLAGS) -Mdir $(SCHED_TOP_DIR)/obj $(SCHED_TOP_RTL) $(SCHED_TOP_DV) \
	  > $(SCHED_TOP_DIR)/build.log 2>&1 || (tail -40 $(SCHED_TOP_DIR)/build.log; exit 1)

# One process per case; a case that stops without its result line fails
sched_top_run = \
	  name=$${t%%:*}; seed=$${t\#\#*:}; log=$(SCHED_TOP_DIR)/$$name.$$seed.log; \
	  $(SCHED_TOP_BIN) +TEST=$$name +SEED=$$seed +BATCHES=$(1) +verilator+seed+$$seed \
	    +verilator+rand+reset+2 $(call kd_cov_run,sched-top-$$name-$$seed) > $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL) sched-top-" $$log; \
	  if grep -q "^FAIL sched-top-" $$log; then fail=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q "^PASS sched-top-$$name.$$seed " $$log; then \
	    tail -3 $$log; echo "FAIL sched-top-$$name.$$seed stopped"; fail=1; fi

.PHONY: test-sched-top perf-sched sched-top-long sched-top-build
sched-top-build: $(SCHED_TOP_BIN)

test-sched-top:
	@$(MAKE) --no-print-directory sched-top-build > /dev/null 2>&1 \
	  || { tail -20 $(SCHED_TOP_DIR)/build.log 2>/dev/null; echo "FAIL sched-top-build"; exit 1; }
	@fail=0; for t in $(SCHED_TOP_TESTS); do \
	  $(call sched_top_run,$(SCHED_TOP_BATCHES)); \
	done; exit $$fail

perf-sched:
	@$(MAKE) --no-print-directory sched-top-build > /dev/null 2>&1 \
	  || { tail -20 $(SCHED_TOP_DIR)/build.log 2>/dev/null; echo "FAIL sched-top-build"; exit 1; }
	@fail=0; t=perf:1; echo "command: $(SCHED_TOP_BIN) +TEST=perf +SEED=1"; \
	  $(call sched_top_run,1); \
	  grep '^PERF_SCHED' $(SCHED_TOP_DIR)/perf.1.log; exit $$fail

sched-top-long:
	@$(MAKE) --no-print-directory sched-top-build > /dev/null 2>&1 \
	  || { tail -20 $(SCHED_TOP_DIR)/build.log 2>/dev/null; echo "FAIL sched-top-build"; exit 1; }
	@fail=0; for s in $(SCHED_TOP_LONG_SEEDS); do t=schedule:$$s; \
	  $(call sched_top_run,$(SCHED_TOP_LONG_BATCHES)); \
	done; exit $$fail
