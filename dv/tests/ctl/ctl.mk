# =============================================================================
# ctl.mk : top-level control-path tests of kd_top
# =============================================================================
# make test-top-ctl [TOPCTL_SEEDS="1 2"] [TOPCTL_INIT=0]   (from the repository root)

TOPCTL_TESTS := tap_walk tap_idcode tap_bypass tap_boundary tap_update_ir_edge regacc_rw \
                regacc_overrun regacc_tlr regacc_inflight_tlr tlr_resync prog_load proc_flow \
                proc_errors proc_sync xtap_div8 xtap_div256 xtap_late_sample chain_shift \
                shift_abort apb_errors irq lock reset_func reset_tap reset_por
TOPCTL_SEEDS ?= 1
TOPCTL_INIT  ?= 2

TOPCTL_DIR   := $(BUILD)/top_ctl
TOPCTL_BIN   := $(TOPCTL_DIR)/obj/Vkd_ctl_tb
TOPCTL_RTL   := $(shell cat rtl/kd_top.f)
TOPCTL_DV    := dv/ref/kd_ref_pkg.sv dv/tb/kd_asm_pkg.sv \
                $(filter-out dv/tb/kd_asm_pkg.sv,$(sort $(wildcard dv/tb/*.sv))) \
                dv/tests/ctl/kd_ctl_tb.sv $(call kd_cov_src,$(COV_TOP_BINDS))
TOPCTL_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique \
                -Irtl/top -Idv/tests/ctl --top-module kd_ctl_tb $(KD_VFLAGS) \
                $(addprefix -y ,$(sort $(dir $(TOPCTL_RTL))))

$(TOPCTL_BIN): $(TOPCTL_RTL) $(TOPCTL_DV) dv/tests/ctl/kd_ctl_tests.svh
	@mkdir -p $(TOPCTL_DIR)
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(TOPCTL_FLAGS) -Mdir $(TOPCTL_DIR)/obj $(TOPCTL_RTL) $(TOPCTL_DV) \
	  > $(TOPCTL_DIR)/build.log 2>&1 || (tail -40 $(TOPCTL_DIR)/build.log; exit 1)

.PHONY: test-top-ctl
test-top-ctl: $(TOPCTL_BIN)
	@for t in $(TOPCTL_TESTS); do for s in $(TOPCTL_SEEDS); do \
	  $(TOPCTL_BIN) +test=$$t +seed=$$s +verilator+seed+$$s +verilator+rand+reset+$(TOPCTL_INIT) \
	    $(call kd_cov_run,top-ctl-$$t-$$s) > $(TOPCTL_DIR)/$$t.$$s.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $(TOPCTL_DIR)/$$t.$$s.log | tail -1 | grep . \
	    || echo "FAIL $$t seed=$$s no-result"; \
	done; done
