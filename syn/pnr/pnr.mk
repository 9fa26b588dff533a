# =============================================================================
# pnr.mk : ASAP7 layout of the shipped tops and of kd_top by unit
# =============================================================================
# One layout at a time. Figures come from syn/pnr/read_pnr.py on the reports
# under $(PNR_DIR)/orfs/reports/asap7/<run>/base/.

PNR_DIR   := $(BUILD)/pnr
PNR_CORES ?= 4

# Run name : top : parameters (NAME=VALUE, comma separated), smallest first
PNR_UNITS := kd_tap:kd_tap: \
             kd_apb_slave:kd_apb_slave: \
             kd_tap_bridge:kd_tap_bridge: \
             kd_regbus:kd_regbus: \
             kd_glb_regs:kd_glb_regs: \
             kd_fuse_ctrl:kd_fuse_ctrl: \
             kd_mbist_ctrl:kd_mbist_ctrl: \
             kd_ict:kd_ict: \
             kd_bist_sched:kd_bist_sched: \
             kd_net_hub:kd_net_hub: \
             kd_proc_top:kd_proc_top:
PNR_ALL   := kd_net_router:kd_net_router: \
             kd_scan_ep:kd_scan_ep: \
             $(PNR_UNITS) \
             kd_mem_collar-4096x72:kd_mem_collar:DEPTH=4096,WIDTH=72,RD_LAT=2,SPARE_ROWS=4,SPARE_COLS=2 \
             kd_mem_collar-16384x144:kd_mem_collar:DEPTH=16384,WIDTH=144,RD_LAT=3,SPARE_ROWS=4,SPARE_COLS=2
PNR_RUNS  ?= $(PNR_ALL)

# Core utilization (%) per run where the default of 40 does not fit
PNR_UTIL_kd_net_hub  ?= 30
# Mostly macro area. At 40% its detailed routing passed 10 GB and was
# killed for memory, so the die is made smaller to route fewer tracks.
PNR_UTIL_kd_proc_top ?= 55

# Hold repair margin (ps) per run where the default of 15 does not fit. The
# write address pins of kd_ict's code RAM macro ended at -3.6 ps at the fast
# corner after routing with 15 ps, because the routed parasitics differ from
# the estimate that hold is repaired on.
PNR_HOLD_kd_ict      ?= 30

# Shell expression for the PNR_<1>_<run> setting of the run in $$run
pnr_run_value = $$(printf '%s\n' $(foreach s,$(PNR_RUNS),$(firstword $(subst :, ,$(s)))=$(PNR_$(1)_$(firstword \
                  $(subst :, ,$(s))))) | sed -n "s|^$$run=||p")

.PHONY: pnr pnr-report
pnr:
	@mkdir -p $(PNR_DIR)
	@for spec in $(PNR_RUNS); do \
	  run=$${spec%%:*}; rest=$${spec#*:}; top=$${rest%%:*}; params=$$(echo $${rest#*:} | tr ',=' '  '); \
	  flist=rtl/$$top.f; [ -f $$flist ] || flist=rtl/kd_top.f; \
	  util=$(call pnr_run_value,UTIL); \
	  hold=$(call pnr_run_value,HOLD); \
	  start=$$(date +%s); \
	  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp NUM_CORES=$(PNR_CORES) \
	    make -C $(FLOW_HOME) DESIGN_CONFIG=$(SYNTH_ROOT)/syn/pnr/config.mk \
	      WORK_HOME=$(SYNTH_ROOT)/$(PNR_DIR)/orfs KD_ROOT=$(SYNTH_ROOT) KD_TOP=$$top \
	      KD_FLIST=$(SYNTH_ROOT)/$$flist KD_RUN=$$run KD_PARAMS="$$params" KD_UTIL="$$util" KD_HOLD="$$hold" \
	      POST_FINAL_REPORT_TCL=$(SYNTH_ROOT)/syn/pnr/signoff.tcl \
	      finish > $(PNR_DIR)/$$run.log 2>&1 || echo "layout failed: $(PNR_DIR)/$$run.log"; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$$run.seconds; \
	  echo "$$run: $$(cat $(PNR_DIR)/$$run.seconds) s"; \
	done
	@$(PYTHON) syn/pnr/read_pnr.py $(PNR_DIR) $(foreach spec,$(PNR_RUNS),$(firstword $(subst :, ,$(spec))))

# Figures of runs already made, without running the flow
pnr-report:
	@$(PYTHON) syn/pnr/read_pnr.py $(PNR_DIR) $(foreach spec,$(PNR_RUNS),$(firstword $(subst :, ,$(spec))))
