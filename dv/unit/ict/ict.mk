# =============================================================================
# ict.mk : build and run the interconnect test engine bench
# =============================================================================

# make -f dv/unit/ict/ict.mk ict-ci [ICT_SEED=n] [ICT_TESTS="names"] (run from the repository root)

BUILD       ?= build
ICT_BUILD   ?= $(BUILD)/ict
ICT_OBJ     := $(ICT_BUILD)/obj
ICT_BIN     := $(ICT_OBJ)/Vkd_ict_tb
ICT_SEED    ?= 1
ICT_TESTS   ?= ci reset_first sched_port sched_own
ICT_CASES   ?= 100
ICT_PERF_SEED  ?= 2026
ICT_PERF_CASES ?= 2000
ICT_PERF_CI_CASES ?= 200

# The bench's initial process compiles to one C++ function of about 8 MB,
# which gcc takes many minutes to optimize. Unoptimized, the bench builds in
# about 2 minutes and the CI cases run in about 25 s. For long perf-ict runs
# build it with ICT_OPT=-Os in a BUILD of its own.
ICT_OPT     ?= -O0

ICT_RTL := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ict_pkg.sv \
           rtl/common/kd_sync.sv rtl/common/kd_ram_1r1w.sv \
           rtl/ict/kd_ict_codegen.sv rtl/ict/kd_ict_lanes.sv rtl/ict/kd_ict_table.sv \
           rtl/ict/kd_ict_seq.sv rtl/ict/kd_ict_regs.sv rtl/ict/kd_ict.sv
ICT_TB  := dv/unit/ict/kd_ict_ref_pkg.sv dv/unit/ict/kd_ict_d2d_model.sv \
           dv/unit/ict/kd_ict_reg_bfm.sv dv/unit/ict/kd_ict_tb.sv $(call kd_cov_src,kd_cov_ict.sv)

.PHONY: ict-build ict-ci ict-test perf-ict ict-lint

$(ICT_BIN): $(ICT_RTL) $(ICT_TB) dv/unit/ict/kd_ict_tests.svh
	mkdir -p $(ICT_OBJ)
	verilator --binary --timing --assert -j 2 --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style -Idv/unit/ict $(KD_VFLAGS) \
	  -MAKEFLAGS "OPT_FAST=$(ICT_OPT) OPT_SLOW=$(ICT_OPT) OPT_GLOBAL=$(ICT_OPT)" \
	  --top-module kd_ict_tb --Mdir $(ICT_OBJ) -o Vkd_ict_tb \
	  $(ICT_RTL) $(ICT_TB) > $(ICT_BUILD)/build.log 2>&1 \
	  || (tail -40 $(ICT_BUILD)/build.log; exit 1)

ict-build: $(ICT_BIN)

# Directed tests and a seeded subset of the random cases, the first cycles
# after each reset, then the first cases of the diagnosis target run
ict-ci: $(ICT_BIN)
	@status=0; for t in $(ICT_TESTS); do \
	  log=$(ICT_BUILD)/$$t.log; \
	  $(ICT_BIN) +TEST=$$t +SEED=$(ICT_SEED) +CASES=$(ICT_CASES) $(call kd_cov_run,ict-$$t) > $$log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)" $$log | head -60; \
	  if grep -qE "%Error|%Fatal" $$log || ! grep -q "done, " $$log; then \
	    echo "FAIL ict-$$t stopped: $$(grep -m1 -E '%Error|%Fatal' $$log)"; status=1; fi; \
	  if grep -qE "^(FAIL|ERROR)" $$log; then status=1; fi; \
	done; \
	log=$(ICT_BUILD)/perf_ci.log; \
	$(ICT_BIN) +TEST=perf +SEED=$(ICT_PERF_SEED) +CASES=$(ICT_PERF_CI_CASES) \
	  $(call kd_cov_run,ict-perf-ci) > $$log 2>&1; \
	grep -E "^perf-ict: [0-9]+ cases|above" $$log; \
	if grep -qE "^(FAIL|ERROR)|%Error|%Fatal" $$log || ! grep -q "done, " $$log; then \
	  grep -m3 -E "^(FAIL|ERROR)|%Error|%Fatal" $$log; \
	  echo "FAIL ict-perf-subset seed=$(ICT_PERF_SEED) cases=$(ICT_PERF_CI_CASES)"; status=1; \
	else echo "PASS ict-perf-subset seed=$(ICT_PERF_SEED) cases=$(ICT_PERF_CI_CASES)"; fi; \
	exit $$status

ict-test: ict-ci

# The diagnosis target: 2,000 seeded cases on 512 lanes
perf-ict: $(ICT_BIN)
	@$(ICT_BIN) +TEST=perf +SEED=$(ICT_PERF_SEED) +CASES=$(ICT_PERF_CASES) \
	  $(call kd_cov_run,perf-ict) > $(ICT_BUILD)/perf.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR|perf-ict)" $(ICT_BUILD)/perf.log | head -80; \
	  ! grep -qE "^(FAIL|ERROR)|%Error|%Fatal" $(ICT_BUILD)/perf.log \
	  && grep -q "done, " $(ICT_BUILD)/perf.log

ict-lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD -Wno-SYNCASYNCNET \
	  --top-module kd_ict rtl/pkg/kd_pkg.sv rtl/pkg/kd_ict_pkg.sv rtl/common/*.sv rtl/ict/*.sv
	slang --top kd_ict rtl/pkg/kd_pkg.sv rtl/pkg/kd_ict_pkg.sv rtl/common/*.sv rtl/ict/*.sv
