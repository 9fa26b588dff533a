# =============================================================================
# mbist.mk : unit tests of kd_mbist_ctrl and kd_mem_collar
# =============================================================================
# make test-mbist [MBIST_TESTS="name:seed ..."] [MBIST_DEEP_TESTS="name:seed ..."]

BUILD       ?= build
MBIST_BUILD ?= $(BUILD)/mbist
MBIST_BIN   := $(MBIST_BUILD)/obj/Vkd_mbist_tb
MBIST_RTL   := rtl/pkg/kd_pkg.sv rtl/pkg/kd_mbist_pkg.sv rtl/pkg/kd_ra_pkg.sv \
               $(sort $(wildcard rtl/common/*.sv)) $(sort $(wildcard rtl/mbist/kd_ra*.sv)) \
               rtl/mbist/kd_collar_rb.sv rtl/mbist/kd_collar_repair.sv \
               rtl/mbist/kd_mem_collar.sv rtl/mbist/kd_mbist_ctrl_seq.sv \
               rtl/mbist/kd_mbist_ctrl_regs.sv rtl/mbist/kd_mbist_ctrl_verdict.sv \
               rtl/mbist/kd_mbist_ctrl_log.sv rtl/mbist/kd_mbist_ctrl_rb.sv \
               rtl/mbist/kd_mbist_ctrl.sv
MBIST_TB    := dv/unit/mbist/kd_mbist_tb_pkg.sv dv/unit/mbist/kd_sram_model.sv \
               dv/unit/mbist/kd_collar_slot.sv dv/unit/mbist/kd_mbist_tb.sv \
               $(call kd_cov_src,kd_cov_march.sv $(COV_COLLAR_BINDS))
# Per-cycle code at -O1: the two builds and their cases cost about 10% less
# than at the default -Os, and the cases run eight times slower at -O0
MBIST_FLAGS := --binary --timing --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique $(KD_VFLAGS) \
               $(if $(filter 1,$(LIGHT)),,-MAKEFLAGS OPT_FAST=-O1)

# The deep build adds a 16,384x144 collar and a 3,000x40 collar, and holds
# only the two cases that need them
MBIST_DEEP_BUILD ?= $(BUILD)/mbist_deep
MBIST_DEEP_BIN   := $(MBIST_DEEP_BUILD)/obj/Vkd_mbist_tb

# Test name and seed pairs
MBIST_TESTS ?= marchc:1 march_a:2 march_y:3 march_col:16 march_col:17 march_col:18 \
               march_col:19 march_col_runs:20 repair:4 final_pass:9 spare_joint:10 \
               unrep_joint:11 clear_soft_retire:12 verdict_late:13 lock:5 regs:6 reset:7 \
               random:101 random:102 random:103 random:104 random:105 random:106 \
               random:107 random:108 memsel:201 memsel:202 memsel_sched:203 memsel_sched:204 \
               memsel_repair:205 memsel_repair:206 memsel_zero:207 sched_ready:208 sched_end:209 \
               sched_own:210 sched_collide:211 abort_ack:212 abort_ack:213
# Mutant runs (LIGHT=1) skip the deep build, which would double their build
MBIST_DEEP_TESTS ?= $(if $(filter 1,$(LIGHT)),,full_depth:14 odd_depth:21)

.PHONY: test-mbist mbist-build

mbist-build: $(MBIST_BIN) $(MBIST_DEEP_BIN)

$(MBIST_BIN): $(MBIST_RTL) $(MBIST_TB)
	@mkdir -p $(MBIST_BUILD)/obj
	verilator $(MBIST_FLAGS) --top-module kd_mbist_tb -Mdir $(MBIST_BUILD)/obj \
	  $(MBIST_RTL) $(MBIST_TB) > $(MBIST_BUILD)/build.log 2>&1 \
	  || (tail -40 $(MBIST_BUILD)/build.log; false)

$(MBIST_DEEP_BIN): $(MBIST_RTL) $(MBIST_TB)
	@mkdir -p $(MBIST_DEEP_BUILD)/obj
	verilator $(MBIST_FLAGS) +define+KD_MBIST_DEEP --top-module kd_mbist_tb \
	  -Mdir $(MBIST_DEEP_BUILD)/obj $(MBIST_RTL) $(MBIST_TB) > $(MBIST_DEEP_BUILD)/build.log 2>&1 \
	  || (tail -40 $(MBIST_DEEP_BUILD)/build.log; false)

# Each case runs in its own process with its own seed
test-mbist: $(MBIST_BIN) $(if $(MBIST_DEEP_TESTS),$(MBIST_DEEP_BIN))
	@fail=0; for t in $(MBIST_TESTS) $(addprefix deep:,$(MBIST_DEEP_TESTS)); do \
	  bin=$(MBIST_BIN); dir=$(MBIST_BUILD); \
	  case $$t in deep:*) t=$${t#deep:}; bin=$(MBIST_DEEP_BIN); dir=$(MBIST_DEEP_BUILD);; esac; \
	  name=$${t%%:*}; seed=$${t##*:}; log=$$dir/$$name.$$seed.log; \
	  $$bin +TEST=$$name +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call kd_cov_run,mbist-$$name-$$seed) > $$log 2>&1; rc=$$?; \
	  grep -E "^(INFO|MARCHC_CYCLES|ERROR)" $$log | head -20; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$name" $$log; then echo "PASS mbist_$$name.$$seed"; \
	  else tail -5 $$log; echo "FAIL mbist_$$name.$$seed"; fail=1; fi; \
	done; exit $$fail
