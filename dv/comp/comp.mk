# =============================================================================
# comp.mk : scan compression table checks and targets
# =============================================================================

COMP_BUILD        := $(BUILD)/comp
COMP_SEEDS        ?= 1 2
COMP_ENC_PATTERNS ?= 1000
COMP_ENC_SIM      ?= 40
COMP_DET_CASES    ?= 300

.PHONY: comp-tables comp-gen comp-encode comp-detect comp-ci

comp-tables:
	@$(PYTHON) dv/comp/gen_comp_tables.py

# Runs one bench case per seed and prints its figures: comp_run,NAME,ARGS,TAG
comp_run = for s in $(COMP_SEEDS); do \
	  $(FAR_COMP_BIN) +seed=$$s +test=$(1) $(2) +verilator+seed+$$s \
	    $(call kd_cov_run,$(3)-$$s) > $(COMP_BUILD)/$(3)_$$s.log 2>&1; \
	  grep -E "^(GEN|RATE|DETECT|DETECT-ALL|DETECT-X|ALIAS|UNKNOWN|SINGLE|ENCODE-SIM) " $(COMP_BUILD)/$(3)_$$s.log; \
	  if grep -q "^PASS" $(COMP_BUILD)/$(3)_$$s.log; then echo "PASS $(3) seed=$$s"; \
	  else grep -E "^(FAIL|ERROR)" $(COMP_BUILD)/$(3)_$$s.log | head -5; echo "FAIL $(3) seed=$$s"; fi; \
	done

comp-gen: $(FAR_COMP_BIN)
	@mkdir -p $(COMP_BUILD)
	@$(call comp_run,comp_gen,,comp-gen)

comp-detect: $(FAR_COMP_BIN)
	@mkdir -p $(COMP_BUILD)
	@$(call comp_run,comp_detect,+cases=$(COMP_DET_CASES),comp-detect)

# The rate is measured with CI = 4 and W = 8. The W = 0 rate is printed
# for comparison and has no pass criterion.
comp-encode: $(FAR_COMP_BIN)
	@mkdir -p $(COMP_BUILD)
	@$(PYTHON) dv/comp/kd_comp_encode.py --ci 4 --w 8 --e 64 --l 1000 --density 0.01 \
	  --patterns $(COMP_ENC_PATTERNS) --write $(COMP_ENC_SIM) --out $(COMP_BUILD)/encode.txt \
	  > $(COMP_BUILD)/encode.log 2>&1; \
	  grep -E "^(ENCODE|PASS|FAIL)" $(COMP_BUILD)/encode.log || echo "FAIL comp-encode no result"
	@if [ "$(COMP_ENC_W0)" = "1" ]; then \
	  $(PYTHON) dv/comp/kd_comp_encode.py --ci 4 --w 0 --e 64 --l 1000 --density 0.01 \
	    --patterns $(COMP_ENC_PATTERNS) --write 0 --min-rate 0 --name comp-encode-w0 \
	    --out $(COMP_BUILD)/encode_w0.txt > $(COMP_BUILD)/encode_w0.log 2>&1; \
	  grep -E "^ENCODE" $(COMP_BUILD)/encode_w0.log; fi
	@$(call comp_run,comp_encode,+encfile=$(COMP_BUILD)/encode.txt +encmax=$(COMP_ENC_SIM),comp-encode-sim)

# Seeded subset of the three targets for make test
comp-ci:
	@$(MAKE) --no-print-directory comp-gen COMP_SEEDS=3
	@$(MAKE) --no-print-directory comp-detect COMP_DET_CASES=100 COMP_SEEDS=3
	@$(MAKE) --no-print-directory comp-encode COMP_ENC_PATTERNS=200 COMP_ENC_SIM=10 COMP_SEEDS=3

# The logic BIST worked example of the endpoint specification, section 4.6
.PHONY: lbist-example
lbist-example:
	@$(PYTHON) dv/comp/lbist_example.py
