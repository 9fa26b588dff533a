# =============================================================================
# sched.mk : unit bench of the BIST scheduler
# =============================================================================
# make test-sched [SCHED_TESTS="name:seed ..."] [SCHED_CI_BATCHES=n]
# make sched-schedule [SCHED_SCHEDULE_SEEDS="..."] [SCHED_SCHEDULE_BATCHES=n]

BUILD       ?= build
SCHED_BUILD ?= $(BUILD)/sched
SCHED_BIN   := $(SCHED_BUILD)/obj/Vkd_sched_tb
SCHED_RTL   := rtl/pkg/kd_pkg.sv rtl/pkg/kd_sched_pkg.sv $(sort $(wildcard rtl/common/*.sv)) \
               $(sort $(wildcard rtl/sched/*.sv))
SCHED_TB    := dv/ref/kd_sched_ref_pkg.sv dv/unit/sched/kd_sched_eng_model.sv \
               dv/unit/sched/kd_sched_net_model.sv dv/unit/sched/kd_sched_reg_bfm.sv \
               dv/unit/sched/kd_sched_tb.sv
# Mutant runs (LIGHT=1) keep the unoptimized build of KD_VFLAGS, because
# their single cases cost less than the optimizer
SCHED_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -Idv/unit/sched $(KD_VFLAGS) \
               $(if $(filter 1,$(LIGHT)),,-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")

# Test name and seed pairs of the CI subset; random runs SCHED_CI_BATCHES
SCHED_TESTS      ?= basic:1 results:2 refuse:3 stagger:4 barrier:5 stop_on_fail:6 lost:7 \
                    abort:8 lock:9 reset:10 regs:11 meet:12 fuse:13 sof_abort_lock:14 \
                    release_idle:15 release_held:16 \
                    meet_lock_end:17 meet_lock_write:18 meet_sof_take:19 meet_timeouts:20 \
                    meet_stop_wait:21 meet_release_late:22 meet_answer:23 stop_timeout:24 \
                    stop_time:25 run_release:26 engine_flags:27 first_cycle:28 \
                    random:101 random:102 random:103 random:104
SCHED_CI_BATCHES ?= 100

# The schedule target: at least 500 seeded batches
SCHED_SCHEDULE_SEEDS   ?= 201 202 203 204 205 206 207 208 209 210
SCHED_SCHEDULE_BATCHES ?= 100

.PHONY: test-sched sched-schedule sched-build

sched-build: $(SCHED_BIN)

$(SCHED_BIN): $(SCHED_RTL) $(SCHED_TB) $(wildcard dv/unit/sched/*.svh)
	@mkdir -p $(SCHED_BUILD)/obj
	verilator $(SCHED_FLAGS) --top-module kd_sched_tb -Mdir $(SCHED_BUILD)/obj \
	  $(SCHED_RTL) $(SCHED_TB) > $(SCHED_BUILD)/build.log 2>&1 \
	  || (tail -40 $(SCHED_BUILD)/build.log; false)

# A build error prints no result line, so that it counts as a build failure
# and never as a failing case. One process per case, each with its own seed. The bench prints a result
# line per check; a case that stops without its main line fails by name.
sched_run = \
	  name=$${t%%:*}; seed=$${t\#\#*:}; log=$(SCHED_BUILD)/$$name.$$seed.log; \
	  $(SCHED_BIN) +TEST=$$name +SEED=$$seed +BATCHES=$(1) +verilator+seed+$$seed \
	    +verilator+rand+reset+2 $(call kd_cov_run,sched-$$name-$$seed) > $$log 2>&1; rc=$$?; \
	  grep -E "^(INFO|ERROR)" $$log | head -20; \
	  grep -E "^(PASS|FAIL) sched-" $$log; \
	  if grep -q "^FAIL sched-" $$log; then fail=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q "^PASS sched-$$name.$$seed" $$log; then \
	    tail -3 $$log; echo "FAIL sched-$$name.$$seed stopped"; fail=1; fi

test-sched:
	@$(MAKE) --no-print-directory sched-build > /dev/null 2>&1 \
	  || { tail -20 $(SCHED_BUILD)/build.log 2>/dev/null; echo "sched-build failed"; exit 1; }
	@fail=0; for t in $(SCHED_TESTS); do \
	  $(call sched_run,$(SCHED_CI_BATCHES)); \
	done; exit $$fail

sched-schedule:
	@$(MAKE) --no-print-directory sched-build > /dev/null 2>&1 \
	  || { tail -20 $(SCHED_BUILD)/build.log 2>/dev/null; echo "sched-build failed"; exit 1; }
	@fail=0; for s in $(SCHED_SCHEDULE_SEEDS); do t=random:$$s; \
	  $(call sched_run,$(SCHED_SCHEDULE_BATCHES)); \
	done; \
	total=$$(cat $(addprefix $(SCHED_BUILD)/random.,$(addsuffix .log,$(SCHED_SCHEDULE_SEEDS))) \
	  | sed -n 's/^INFO sched-random.*: \([0-9]*\) batches.*/\1/p' | awk '{n += $$1} END {print n + 0}'); \
	echo "sched-schedule: $$total batches over seeds $(SCHED_SCHEDULE_SEEDS)"; \
	if [ $$total -lt 500 ]; then echo "FAIL sched-schedule-count ($$total batches, 500 needed)"; fail=1; \
	else echo "PASS sched-schedule-count"; fi; exit $$fail
