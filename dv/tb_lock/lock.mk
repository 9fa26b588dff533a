# =============================================================================
# lock.mk : lifecycle-lock top-level tests and the OpenOCD session
# =============================================================================
# make test-lock [LOCK_SEEDS="1 2"]    make openocd    (from the repository root)

BUILD     ?= build
VERILATOR ?= verilator

LOCK_TESTS := checker_selftest locked_reset lc_inconsistent unlocked lock_inflight r1_crc r2_boot_lock r3_tck_stopped \
              r5_func_reset swlock_resets r6_window dr4_tlr reset_trst reset_func \
              fuse_len_overrun fuse_changed_retry fuse_void_recover fuse_reset_recover \
              fuse_por_recover
LOCK_SEEDS ?= 1

VLOCK_DIR   := $(BUILD)/vlock
LOCK_BIN    := $(VLOCK_DIR)/obj/Vkd_tb_lock
LOCK_RTL    := $(shell cat rtl/kd_top.f rtl/kd_net_router.f rtl/kd_scan_ep.f rtl/kd_mem_collar.f \
                 | awk '!seen[$$0]++')
LOCK_DV     := dv/ref/kd_ref_pkg.sv dv/ref/kd_fuse_ref_pkg.sv dv/tb/kd_asm_pkg.sv \
               dv/models/kd_efuse_model.sv dv/tb/kd_apb_bfm.sv dv/tb/kd_jtag_bfm.sv \
               dv/tb/kd_bsr_model.sv dv/tb/kd_quad_harness.sv dv/tb_lock/kd_lock_sram.sv \
               dv/tb_lock/kd_lock_core.sv dv/tb_lock/kd_lock_checker.sv dv/tb_lock/kd_tb_lock.sv \
               $(call kd_cov_src,$(COV_TOP_BINDS) $(COV_COLLAR_BINDS) kd_cov_ep.sv kd_cov_ep_lbist.sv)
# Library directories find a module a file list does not name yet
LOCK_YDIRS  := $(addprefix -y ,$(sort $(dir $(wildcard rtl/*/*.sv))))
LOCK_FLAGS  := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
               -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique \
               -Irtl/top -Idv/tb_lock $(LOCK_YDIRS) $(KD_VFLAGS)

$(LOCK_BIN): $(LOCK_RTL) $(LOCK_DV) dv/tb_lock/kd_lock_tests.svh dv/tb_lock/kd_lock_fuse_tests.svh
	@mkdir -p $(VLOCK_DIR)
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(LOCK_FLAGS) --top-module kd_tb_lock -Mdir $(VLOCK_DIR)/obj \
	  $(LOCK_RTL) $(LOCK_DV) > $(VLOCK_DIR)/build.log 2>&1 \
	  || (tail -40 $(VLOCK_DIR)/build.log; exit 1)

.PHONY: test-lock
test-lock: $(LOCK_BIN)
	@for t in $(LOCK_TESTS); do for s in $(LOCK_SEEDS); do \
	  $(LOCK_BIN) +test=$$t +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	    $(call kd_cov_run,lock-$$t-$$s) > $(VLOCK_DIR)/$$t.$$s.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $(VLOCK_DIR)/$$t.$$s.log | tail -1 | grep . \
	    || echo "FAIL $$t seed=$$s no-result"; \
	done; done

# -----------------------------------------------------------------------------
# OpenOCD over remote_bitbang: four daisy-chained quadrants
# -----------------------------------------------------------------------------
RBB_BIN   := $(VLOCK_DIR)/rbb/Vkd_tb_rbb
RBB_DV    := dv/ref/kd_ref_pkg.sv dv/models/kd_efuse_model.sv dv/tb/kd_apb_bfm.sv \
             dv/openocd/kd_tb_rbb.sv
RBB_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
             -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique -Irtl/top \
             $(LOCK_YDIRS)

$(RBB_BIN): $(shell cat rtl/kd_top.f) $(RBB_DV) dv/openocd/kd_rbb_server.c
	@mkdir -p $(VLOCK_DIR)/rbb
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(RBB_FLAGS) --top-module kd_tb_rbb -Mdir $(VLOCK_DIR)/rbb \
	  $(shell cat rtl/kd_top.f) $(RBB_DV) dv/openocd/kd_rbb_server.c \
	  > $(VLOCK_DIR)/rbb_build.log 2>&1 || (tail -40 $(VLOCK_DIR)/rbb_build.log; exit 1)

.PHONY: openocd
openocd: $(RBB_BIN)
	@sh dv/openocd/run_openocd.sh $(RBB_BIN) $(VLOCK_DIR)/openocd
