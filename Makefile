# =============================================================================
# Makefile : lint, elaboration, tests, mutants and synthesis
# =============================================================================

BUILD      ?= build
VERILATOR  ?= verilator
YOSYS      ?= yosys
SLANG      ?= slang
PYTHON     ?= python3
JOBS       ?= $(shell nproc 2>/dev/null || echo 2)

SHIPPED_TOPS := kd_top kd_net_router kd_scan_ep kd_mem_collar

RTL_PKGS   := rtl/pkg/kd_pkg.sv $(filter-out rtl/pkg/kd_pkg.sv,$(sort $(wildcard rtl/pkg/*.sv)))
RTL_COMMON := $(sort $(wildcard rtl/common/*.sv))

# UNUSEDPARAM: the packages serve all four tops, and each top uses a part
# SYMRSVDWORD: the link field `abort` is the protocol's name, a C++ word only
LINT_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD
SIM_FLAGS    := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                -Wno-MULTIDRIVEN -O2 --x-assign unique --x-initial unique

# Suites run by `make test` and `make coverage`, one PASS or FAIL line per case,
# longest first so that the suites side by side end close together
TEST_SUITES ?= test-mem+perf-march test-scan+perf-net test-ict-top test-mbist test-top-ctl test-sched-top \
               test-far+comp-ci+lbist-ci test-proc ctl-test ict-ci test-lock test-ra test-hub \
               test-fuse test-sched openocd comp-tables+lbist-example

# Verilator's run-time library is compiled once for each set of flags and
# shared by every bench. A caller's own OBJCACHE takes precedence.
OBJCACHE ?= $(PYTHON) $(CURDIR)/dv/vlt_rtcache.py
export OBJCACHE

# Command put before every whole-quadrant bench build, such as a lock that
# keeps a shared machine to one of these builds at a time
BIG_BUILD_PREFIX ?=

.PHONY: all lint elab test coverage cov-report ci regress mutants mutants-ci mutants-regress formal \
        synth clean
all: lint elab test

# CI: every check as one suite, ending with the pass/fail summary. The
# suites are built once with coverage and their results count as the test
# run, which costs less than building them twice. CI_COVERAGE=0 runs them
# without coverage.
CI_COVERAGE ?= 1

# The quadrant memory bench runs without coverage in CI, because the March
# unit bench covers the same RTL. `make coverage` includes it.
CI_PLAIN_SUITES := test-mem+perf-march
CI_COV_SUITES   := $(filter-out $(CI_PLAIN_SUITES),$(TEST_SUITES))

# The mutant rows start first, as the longest suite, and the short checks
# come last to fill the cores while the last benches run.
ci:
ifeq ($(CI_COVERAGE),1)
	@rm -rf $(COV_BUILD)/dat
	@$(PYTHON) dv/run_suites.py --show formal --show cov-report mutants-ci $(CI_PLAIN_SUITES) \
	  COVERAGE=1 BUILD=$(COV_BUILD) $(CI_COV_SUITES) COVERAGE=0 BUILD=$(BUILD) lint elab formal \
	  --then 'COV_SUITES=$(CI_COV_SUITES)' cov-report
else
	@$(PYTHON) dv/run_suites.py --show formal mutants-ci $(TEST_SUITES) lint elab formal
endif

# -----------------------------------------------------------------------------
# Regression: the full sweeps and the mutant rows that CI leaves out
# -----------------------------------------------------------------------------
# Each of these has a seeded subset in CI. The benches are built in a folder
# of their own, the endpoint benches at -O1 and the analyser benches at -Os
# for the long runs.
REGRESS_BUILD  ?= build/regress
REGRESS_SUITES ?= mutants-regress perf-ict ra-check test-mem-full sched-schedule perf-sched+sched-top-long \
                  scan-lbist+lbist-field+perf-lbist+perf-comp+scan-long \
                  test-ep-lbist+lbist-sig+lbist-detect+lbist-unknown comp-gen+comp-detect+comp-encode

regress:
	@$(PYTHON) dv/run_suites.py BUILD=$(REGRESS_BUILD) FAR_OPT=-O1 RA_OPT=-Os $(REGRESS_SUITES)

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped top, Verible style lint
# -----------------------------------------------------------------------------
lint:
	@mkdir -p $(BUILD)/lint
	@for top in $(SHIPPED_TOPS); do \
	  if $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$top.f --top-module $$top \
	       > $(BUILD)/lint/$$top.verilator.log 2>&1; then echo "PASS lint-verilator-$$top"; \
	  else cat $(BUILD)/lint/$$top.verilator.log | head -40; echo "FAIL lint-verilator-$$top"; fi; \
	  if $(SLANG) -q -f rtl/$$top.f --top $$top > $(BUILD)/lint/$$top.slang.log 2>&1 \
	       && ! grep -q "warning" $(BUILD)/lint/$$top.slang.log; then echo "PASS lint-slang-$$top"; \
	  else head -40 $(BUILD)/lint/$$top.slang.log; echo "FAIL lint-slang-$$top"; fi; \
	done
	@if verible-verilog-lint --rules_config .rules.verible_lint $$(cat rtl/*.f | grep '\.sv$$' | sort -u) \
	     > $(BUILD)/lint/verible.log 2>&1; then echo "PASS lint-verible"; \
	  else head -40 $(BUILD)/lint/verible.log; echo "FAIL lint-verible"; fi

# -----------------------------------------------------------------------------
# Elaboration: Yosys read_slang, no latch, loop, undriven or multiple driver
# -----------------------------------------------------------------------------
ELAB_CONFIGS := kd_top kd_net_router kd_scan_ep kd_mem_collar:64x8 kd_mem_collar:4096x72 \
                kd_mem_collar:16384x144

elab:
	@mkdir -p $(BUILD)/elab
	@for config in $(ELAB_CONFIGS); do \
	  top=$${config%%:*}; params=""; \
	  case $$config in \
	    *:64x8)      params="-G DEPTH=64 -G WIDTH=8 -G RD_LAT=1 -G SPARE_ROWS=1 -G SPARE_COLS=0";; \
	    *:4096x72)   params="-G DEPTH=4096 -G WIDTH=72 -G RD_LAT=2 -G SPARE_ROWS=2 -G SPARE_COLS=1";; \
	    *:16384x144) params="-G DEPTH=16384 -G WIDTH=144 -G RD_LAT=3 -G SPARE_ROWS=4 -G SPARE_COLS=2";; \
	  esac; \
	  name=$$(echo $$config | tr ':' '-'); \
	  if $(YOSYS) -q -l $(BUILD)/elab/$$name.log -p "read_slang -f rtl/$$top.f --top $$top $$params; \
	       hierarchy -top $$top; proc; flatten; opt_clean; check -assert; \
	       select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" > /dev/null 2>&1; \
	  then echo "PASS elab-$$name"; \
	  else grep -iE "error|warning" $(BUILD)/elab/$$name.log | head -20; echo "FAIL elab-$$name"; fi; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@$(PYTHON) dv/run_suites.py $(TEST_SUITES)

# -----------------------------------------------------------------------------
# Coverage: the suites built with line, branch and cover-point coverage
# -----------------------------------------------------------------------------
COVERAGE   ?= 0
COV_BUILD  ?= build/cov
COV_VFLAGS := --coverage-line --coverage-user dv/cov/kd_cov.vlt

# Bind files by the RTL a bench compiles
COV_TOP_BINDS    := kd_cov_top.sv kd_cov_tap.sv kd_cov_net.sv kd_cov_rsp.sv kd_cov_march.sv \
                    kd_cov_ict.sv
COV_COLLAR_BINDS := kd_cov_collar.sv kd_cov_collar_repair.sv kd_cov_ra.sv

# Bench flags, bind files and the data file of one run, all empty unless
# COVERAGE=1. LIGHT=1 compiles the C++ unoptimized, which mutant runs use
# because their short tests cost less than the optimizer.
LIGHT       ?= 0
KD_BUILD_FLAGS = $(if $(filter 1,$(LIGHT)),-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
KD_VFLAGS      = $(if $(filter 1,$(COVERAGE)),$(COV_VFLAGS)) $(KD_BUILD_FLAGS)
# For a bench that sets its own C++ optimization: a -CFLAGS level given after
# KD_VFLAGS overrides the light build's -O0, so such a bench takes this one
KD_OPT_CFLAGS  = -CFLAGS $(if $(filter 1,$(LIGHT)),-O0,-O1)
kd_cov_src   = $(if $(filter 1,$(COVERAGE)),$(addprefix dv/cov/,$(1)))
kd_cov_run   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(BUILD)/dat/$(1).dat)
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(BUILD)/dat)
endif

# Data files of an earlier run are removed first, as they would be merged
coverage:
	@rm -rf $(COV_BUILD)/dat
	@mkdir -p $(COV_BUILD)/dat
	@$(PYTHON) dv/run_suites.py --show cov-report COVERAGE=1 BUILD=$(COV_BUILD) $(TEST_SUITES) \
	  --then cov-report

COV_SUITES ?= $(TEST_SUITES)

cov-report:
	@$(PYTHON) dv/cov/cov_report.py --build $(COV_BUILD) $(subst +, ,$(COV_SUITES))

include $(sort $(wildcard dv/unit/*/*.mk))
include $(sort $(wildcard dv/tests/*/*.mk))
include $(sort $(wildcard dv/tb_*/*.mk))
include $(sort $(wildcard dv/comp/*.mk))
include syn/synth.mk
include syn/pnr/pnr.mk
include dv/gls/gls.mk
include model/model.mk
include formal/equiv_mbist.mk
include formal/equiv_ep_parse.mk

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs applied to copies of the RTL
# -----------------------------------------------------------------------------
mutants:
	@$(PYTHON) dv/mutants/run_mutants.py

# Two control and two data rows of every unit's share, the four rows of the
# compressed-mode generator and compactor, the March scheduler start row, a
# network root row, the root's scheduler source row, the sink's tap row and the
# fuse port's reset row, less the ten slow rows that run in `make regress`:
# 39 rows, 22 in control logic
mutants-ci:
	@$(PYTHON) dv/mutants/run_mutants.py --ci

mutants-regress:
	@$(PYTHON) dv/mutants/run_mutants.py --regress

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at small sizes
# -----------------------------------------------------------------------------
FORMAL_PROOFS ?=

formal:
	@$(PYTHON) formal/run_formal.py --build $(BUILD)/formal $(FORMAL_PROOFS)

clean:
	rm -rf $(BUILD)
