# =============================================================================
# ict_top.mk : interconnect engine tests at kd_top
# =============================================================================
# make -f dv/tb_ict/ict_top.mk test-ict-top [ICT_TOP_SEEDS="1 2"]  (repository root)

BUILD     ?= build
VERILATOR ?= verilator

ICT_TOP_TESTS ?= example11 random remap irq_bist lock_abort ctrl_abort too_many dr1 \
                 func_reset abort_compare_end
ICT_TOP_SEEDS ?= 1

VICTOP_DIR   := $(BUILD)/victop
ICT_TOP_BIN  := $(VICTOP_DIR)/obj/Vkd_tb_ict_top
ICT_TOP_RTL  := $(shell cat rtl/kd_top.f)
ICT_TOP_DV   := dv/tb_ict/kd_a2_ref_pkg.sv dv/models/kd_efuse_model.sv dv/tb/kd_apb_bfm.sv \
                dv/tb/kd_quad_harness.sv dv/tb_ict/kd_d2d_pkg_model.sv dv/tb_ict/kd_tb_ict_top.sv \
                $(call kd_cov_src,$(COV_TOP_BINDS))
ICT_TOP_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                 -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique \
                 -Irtl/top -Idv/tb_ict $(KD_VFLAGS)

$(ICT_TOP_BIN): $(ICT_TOP_RTL) $(ICT_TOP_DV) dv/tb_ict/kd_ict_top_tests.svh
	@mkdir -p $(VICTOP_DIR)
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(ICT_TOP_FLAGS) --top-module kd_tb_ict_top -Mdir $(VICTOP_DIR)/obj \
	  $(ICT_TOP_RTL) $(ICT_TOP_DV) > $(VICTOP_DIR)/build.log 2>&1 \
	  || (tail -40 $(VICTOP_DIR)/build.log; exit 1)

.PHONY: test-ict-top
test-ict-top: $(ICT_TOP_BIN)
	@for t in $(ICT_TOP_TESTS); do for s in $(ICT_TOP_SEEDS); do \
	  $(ICT_TOP_BIN) +test=$$t +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	    $(call kd_cov_run,ict-top-$$t-$$s) > $(VICTOP_DIR)/$$t.$$s.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $(VICTOP_DIR)/$$t.$$s.log | tail -1 | grep . \
	    || echo "FAIL ict_top_$$t seed=$$s no-result"; \
	done; done
