# =============================================================================
# mem.mk : quadrant tests of memory BIST, repair and fuse
# =============================================================================
# make -f dv/tb_mem/mem.mk test-mem [MEM_SEEDS="1 2"]   (from the repository root)
# make -f dv/tb_mem/mem.mk perf-march
# make -f dv/tb_mem/mem.mk test-mem-full

BUILD     ?= build
VERILATOR ?= verilator

MEM_TESTS := march analyse spare_retire tlr lock fuse_boot fuse_crc fuse_program \
             mem_spare_joint mem_unrepairable_joint mem_clear_soft_retire mem_final_pass \
             mem_verdict_timeout mem_march_analyser mem_abort_partial
# About 165,000 cycles and five minutes. The March unit bench runs the same
# geometry at full depth in CI.
MEM_LONG_TESTS := mem_full_depth
MEM_SEEDS ?= 1

MEM_DIR   := $(BUILD)/vmem
MEM_BIN   := $(MEM_DIR)/obj/Vkd_mem_tb
MEM_RTL   := $(shell cat rtl/kd_top.f) \
             $(filter-out $(shell cat rtl/kd_top.f),$(shell cat rtl/kd_mem_collar.f))
MEM_DV    := dv/ref/kd_ref_pkg.sv dv/ref/kd_fuse_ref_pkg.sv dv/tb_mem/kd_mem_ref_pkg.sv \
             dv/tb/kd_apb_bfm.sv dv/tb/kd_jtag_bfm.sv dv/tb/kd_quad_harness.sv \
             dv/models/kd_efuse_model.sv dv/tb_mem/kd_mem_sram.sv dv/tb_mem/kd_mem_slot.sv \
             dv/tb_mem/kd_mem_tb.sv \
             $(call kd_cov_src,$(COV_TOP_BINDS) $(COV_COLLAR_BINDS))
# The 128 collars each get their own copy of the clocked collar code, so the
# model is large. The per-cycle code is built at -O1, which inlines the wide
# word accessors and runs about eight times faster than -O0 for a few more
# minutes of build. The start-up code stays at -O0.
MEM_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
             -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique \
             --output-groups 12 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
             -Irtl/top -Idv/tb_mem $(addprefix -y ,$(filter-out rtl/pkg,$(patsubst %/,%,$(wildcard rtl/*/)))) \
             --top-module kd_mem_tb $(KD_VFLAGS)

$(MEM_BIN): $(MEM_RTL) $(MEM_DV) dv/tb_mem/kd_mem_tests.svh
	@mkdir -p $(MEM_DIR)
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(MEM_FLAGS) -Mdir $(MEM_DIR)/obj $(MEM_RTL) $(MEM_DV) \
	  > $(MEM_DIR)/build.log 2>&1 || (tail -40 $(MEM_DIR)/build.log; exit 1)

.PHONY: test-mem test-mem-full perf-march
test-mem-full: MEM_TESTS := $(MEM_LONG_TESTS)
test-mem test-mem-full: $(MEM_BIN)
	@for t in $(MEM_TESTS); do for s in $(MEM_SEEDS); do \
	  $(MEM_BIN) +test=$$t +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	    $(call kd_cov_run,mem-$$t-$$s) > $(MEM_DIR)/$$t.$$s.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $(MEM_DIR)/$$t.$$s.log | tail -1 | grep . \
	    || echo "FAIL $$t seed=$$s no-result"; \
	done; done

perf-march: $(MEM_BIN)
	@echo "$(MEM_BIN) +test=perf_march +seed=1 +verilator+seed+1 +verilator+rand+reset+2"
	@$(MEM_BIN) +test=perf_march +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
	  $(call kd_cov_run,perf-march) \
	  > $(MEM_DIR)/perf_march.1.log 2>&1; \
	grep -E '^(MARCHC_CYCLES|PASS|FAIL|CHECK)' $(MEM_DIR)/perf_march.1.log
