# =============================================================================
# model.mk : Murphi models of the two ordering protocols
# =============================================================================
# Run from the repository root, outside CI:
#   make -f model/model.mk model          one PASS or FAIL line per model
#   make -f model/model.mk model-mutants  one line per seeded fault

BUILD         ?= build
RUMUR         ?= rumur
CC            ?= cc
MODEL_DIR     := $(BUILD)/model
MODEL_CFLAGS  := -O2 -mcx16
MODEL_THREADS ?= 2

# Configurations: a model source with some const values changed
MODEL_CONFIGS ?= regacc regacc-no-func-reset regacc-done-rule \
                 regacc-busy-strict regacc-fresh-any-busy regacc-iclk-stall \
                 regacc-arm-idle root-order root-order-no-error root-order-large \
                 root-order-sched
# The done-rule, strict busy-rule, fresh-answer and i_clk stall
# configurations keep their counterexamples: each must still find its error.
# regacc-arm-idle checks the premise of the RTL assertion a_arm_idle.

# Seeded faults: each must be caught (the verifier reports an error)
MODEL_MUTANTS ?= mut-tlr-clears-toggle mut-busy-ignores-pending mut-busy-ignores-reset \
                 mut-update-ignores-busy mut-toggle-from-update mut-view-reset-direct \
                 mut-ack-taken-when-not-pending mut-ack-sync-stuck mut-inline-ignores-idle \
                 mut-idle-ignores-desc-queue mut-no-flush-on-error mut-abort-flit-not-last \
                 mut-sched-ignores-drain mut-drain-ignores-inline

# Shell helper: run_cfg NAME SOURCE SED-EDIT THREADS EXPECT (pass or error)
# The regacc models run on one thread so a counterexample is a shortest one
define MODEL_RUN
run_cfg() { \
  name=$$1; src=$$2; edit=$$3; threads=$$4; expect=$$5; m=$(MODEL_DIR)/$$name.m; \
  sed "$$edit" model/$$src.m > $$m; \
  if [ -n "$$edit" ] && cmp -s $$m model/$$src.m; then \
    echo "FAIL model-$$name (edit did not apply)"; return; fi; \
  if ! $(RUMUR) --threads $$threads --output $(MODEL_DIR)/$$name.c $$m \
       > $(MODEL_DIR)/$$name.gen.log 2>&1 \
     || ! $(CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread \
       > $(MODEL_DIR)/$$name.cc.log 2>&1; then \
    echo "FAIL model-$$name (does not build, see $(MODEL_DIR)/$$name.gen.log)"; return; fi; \
  start=$$(date +%s); \
  $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; \
  secs=$$(( $$(date +%s) - start )); \
  states=$$(grep -Eo '[0-9]+ states' $(MODEL_DIR)/$$name.log | tail -1); \
  why=$$(grep -E "Assertion failed|invariant .* failed|liveness property|deadlock|not hit|read of undefined" \
         $(MODEL_DIR)/$$name.log | head -1 | sed 's/^[[:space:]]*//'); \
  if grep -q "No error found" $(MODEL_DIR)/$$name.log; then \
    if [ "$$expect" = pass ]; then echo "PASS model-$$name ($$states, $${secs} s)"; \
    else echo "FAIL model-$$name (seeded fault not caught; $$states, $${secs} s)"; fi; \
  else \
    if [ "$$expect" = pass ]; then \
      echo "FAIL model-$$name ($$why; $$states; trace in $(MODEL_DIR)/$$name.log)"; \
    else echo "PASS model-$$name (caught: $$why; $$states)"; fi; \
  fi; \
}
endef

.PHONY: model model-mutants
model:
	@mkdir -p $(MODEL_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "FAIL model (rumur not installed)"; exit 1; }
	@$(MODEL_RUN); \
	for cfg in $(MODEL_CONFIGS); do \
	  case $$cfg in \
	    regacc) run_cfg $$cfg regacc '' 1 pass;; \
	    regacc-no-func-reset) run_cfg $$cfg regacc \
	      's/FUNC_RESET : true/FUNC_RESET : false/' 1 pass;; \
	    regacc-done-rule) run_cfg $$cfg regacc \
	      's/DONE_RULE : false/DONE_RULE : true/; s/FUNC_RESET : true/FUNC_RESET : false/' 1 error;; \
	    regacc-busy-strict) run_cfg $$cfg regacc \
	      's/STRICT_BUSY : false/STRICT_BUSY : true/' 1 error;; \
	    regacc-fresh-any-busy) run_cfg $$cfg regacc \
	      's/FRESH_ANY_BUSY : false/FRESH_ANY_BUSY : true/' 1 error;; \
	    regacc-iclk-stall) run_cfg $$cfg regacc \
	      's/ICLK_STALL : false/ICLK_STALL : true/' 1 error;; \
	    regacc-arm-idle) run_cfg $$cfg regacc \
	      's/ARM_IDLE : false/ARM_IDLE : true/' 1 pass;; \
	    root-order) run_cfg $$cfg root_order '' $(MODEL_THREADS) pass;; \
	    root-order-no-error) run_cfg $$cfg root_order \
	      's/READ_ERROR : true/READ_ERROR : false/' $(MODEL_THREADS) pass;; \
	    root-order-large) run_cfg $$cfg root_order \
	      's/NPROG  : 4/NPROG  : 5/; s/QDEPTH : 2/QDEPTH : 3/; s/MAXW   : 6/MAXW   : 8/' $(MODEL_THREADS) pass;; \
	    root-order-sched) run_cfg $$cfg root_order \
	      's/SCHED  : false/SCHED  : true/; s/NPROG  : 4/NPROG  : 3/' $(MODEL_THREADS) pass;; \
	    *) echo "FAIL model-$$cfg (unknown configuration)";; \
	  esac; \
	done

model-mutants:
	@mkdir -p $(MODEL_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "FAIL model-mutants (rumur not installed)"; exit 1; }
	@$(MODEL_RUN); \
	for mut in $(MODEL_MUTANTS); do \
	  case $$mut in \
	    mut-tlr-clears-toggle) run_cfg $$mut regacc \
	      's/^        clear_view();$$/        clear_view(); req_tgl := false;/' 1 error;; \
	    mut-busy-ignores-pending) run_cfg $$mut regacc \
	      's/busy      := in_flight | pend | !xing_live;/busy      := in_flight | !xing_live;/' 1 error;; \
	    mut-busy-ignores-reset) run_cfg $$mut regacc \
	      's/busy      := in_flight | pend | !xing_live;/busy      := in_flight | pend;/' 1 error;; \
	    mut-update-ignores-busy) run_cfg $$mut regacc \
	      's/armed := !cap_busy \& !xing_rst;/armed := !xing_rst;/' 1 error;; \
	    mut-toggle-from-update) run_cfg $$mut regacc \
	      's/start := arm;/start := !cap_busy \& !xing_rst;/' 1 error;; \
	    mut-view-reset-direct) run_cfg $$mut regacc \
	      's/^  rst_unseen := true;$$/  rst_unseen := true; clear_view(); cap_busy := true;/' 1 error;; \
	    mut-ack-taken-when-not-pending) run_cfg $$mut regacc \
	      's/if ack_edge \& pend \& /if ack_edge \& /' 1 error;; \
	    mut-ack-sync-stuck) run_cfg $$mut regacc \
	      's/ack_s1   := ack_tgl;/ack_s1   := ack_s1;/' 1 error;; \
	    mut-inline-ignores-idle) run_cfg $$mut root_order \
	      's/pq.n = 0 \& fetch_idle$$/pq.n = 0/' $(MODEL_THREADS) error;; \
	    mut-idle-ignores-desc-queue) run_cfg $$mut root_order \
	      's/return fstate != F_DRAIN \& dq.n = 0 \&/return fstate != F_DRAIN \&/' $(MODEL_THREADS) error;; \
	    mut-no-flush-on-error) run_cfg $$mut root_order \
	      's/^    q_clear(dq);$$/    dq.n := dq.n;/' $(MODEL_THREADS) error;; \
	    mut-abort-flit-not-last) run_cfg $$mut root_order \
	      's/out_w.last  := true;/out_w.last  := false;/' $(MODEL_THREADS) error;; \
	    mut-sched-ignores-drain) run_cfg $$mut root_order \
	      's/SCHED  : false/SCHED  : true/; s/NPROG  : 4/NPROG  : 3/; s/sch_first  := s_st = S_REQ \& !drain \& !sch_run;/sch_first  := s_st = S_REQ \& !sch_run;/' \
	      $(MODEL_THREADS) error;; \
	    mut-drain-ignores-inline) run_cfg $$mut root_order \
	      's/SCHED  : false/SCHED  : true/; s/NPROG  : 4/NPROG  : 3/; s/drain_done := fetch_idle \& proc != P_IREQ \&/drain_done := fetch_idle \&/' \
	      $(MODEL_THREADS) error;; \
	    *) echo "FAIL model-$$mut (unknown mutant)";; \
	  esac; \
	done
