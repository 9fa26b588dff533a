# =============================================================================
# proc.mk : test processor unit tests
# =============================================================================
# make test-proc [SEED=n]   or   make -f dv/unit/proc/proc.mk test-proc
# (run from the repository root)

BUILD       ?= build
VERILATOR   ?= verilator
SEED        ?= 1
PROC_BUILD  := $(BUILD)/proc
PROC_BIN    := $(PROC_BUILD)/obj/Vkd_proc_tb
PROC_TESTS  := flow loops calls illegal pc_overflow regbus sync_wait ext_default ext_div8 ext_div10 \
               ext_div256 ext_early ext_ops chain chain_rate net nsync abort lock regs reset \
               random_flow abort_more abort_send abort_chunk
PROC_RTL    := rtl/pkg/kd_pkg.sv rtl/pkg/kd_proc_pkg.sv rtl/common/kd_fifo.sv \
               rtl/common/kd_ram_1p.sv rtl/common/kd_ram_1r1w.sv rtl/common/kd_sync.sv \
               $(sort $(wildcard rtl/proc/*.sv))
PROC_TB     := dv/unit/proc/kd_proc_asm_pkg.sv dv/unit/proc/kd_proc_tb_tapdev.sv \
               dv/unit/proc/kd_proc_tb_chain.sv dv/unit/proc/kd_proc_tb.sv
# The 25 cases run for seconds in all, so the C++ is compiled unoptimized.
# Verilator's gate wire elimination is left out, because it spent 30 of the
# 34 s of the verilation on the inlined test tasks and the C++ it writes
# without it is no larger.
PROC_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --top-module kd_proc_tb $(KD_VFLAGS) \
               -fno-gate -CFLAGS -O0

.PHONY: test-proc proc-lint

$(PROC_BIN): $(PROC_RTL) $(PROC_TB) dv/unit/proc/kd_proc_tests.svh
	@mkdir -p $(PROC_BUILD)/obj
	@$(VERILATOR) $(PROC_VFLAGS) -Idv/unit/proc -Mdir $(PROC_BUILD)/obj $(PROC_RTL) $(PROC_TB) \
	  > $(PROC_BUILD)/build.log 2>&1 || (tail -40 $(PROC_BUILD)/build.log; false)

# Each test runs alone with its own seed and watchdog; one PASS or FAIL line each
test-proc: $(PROC_BIN)
	@pass=0; fail=0; \
	for t in $(PROC_TESTS); do \
	  if $(PROC_BIN) +TEST=$$t +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	       $(call kd_cov_run,proc-$$t) > $(PROC_BUILD)/$$t.log 2>&1 && grep -q "^PASS $$t" $(PROC_BUILD)/$$t.log; then \
	    grep "^PASS $$t" $(PROC_BUILD)/$$t.log; pass=$$((pass+1)); \
	  else \
	    echo "FAIL $$t (see $(PROC_BUILD)/$$t.log)"; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "proc: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

proc-lint:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD -Wno-SYNCASYNCNET \
	  --top-module kd_proc_top $(PROC_RTL)
	slang --top kd_proc_top $(PROC_RTL)
