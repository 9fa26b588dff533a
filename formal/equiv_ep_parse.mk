# =============================================================================
# equiv_ep_parse.mk : endpoint parser against its early-return form
# =============================================================================
# make equiv-ep-parse [EQUIV_EP_PARSE_REV=<commit>]

EQUIV_EP_PARSE_REV ?= 722b6f2a2cc1a35490719f5eb12d18ddb9a18b0c
EQUIV_EP_PARSE_DIR := $(BUILD)/equiv-ep-parse

# The old parser reads the current packages
EQUIV_EP_PARSE_OLD = $(filter-out rtl/ep/kd_scan_ep_parse.sv,$(shell cat rtl/kd_scan_ep.f)) \
                     $(EQUIV_EP_PARSE_DIR)/old/kd_scan_ep_parse.sv
EQUIV_EP_PARSE_NEW = $(shell cat rtl/kd_scan_ep.f)

# As for the March controller: both copies start at zero, every input is
# free in every cycle, and dprove must close the miter by induction.
EQUIV_EP_PARSE_YS = \
  read_slang -D SYNTHESIS $(EQUIV_EP_PARSE_OLD) --top kd_scan_ep_parse; \
  hierarchy -top kd_scan_ep_parse; proc; flatten; opt_clean; rename kd_scan_ep_parse gold; \
  design -stash gold; \
  read_slang -D SYNTHESIS $(EQUIV_EP_PARSE_NEW) --top kd_scan_ep_parse; \
  hierarchy -top kd_scan_ep_parse; proc; flatten; opt_clean; rename kd_scan_ep_parse gate; \
  design -stash gate; \
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; \
  miter -equiv -flatten gold gate miter; hierarchy -top miter; \
  memory_map; opt -fast; techmap; opt -fast; dffunmap; async2sync; \
  setundef -undriven -zero; setundef -init -zero; aigmap; opt_clean; \
  write_aiger $(EQUIV_EP_PARSE_DIR)/miter.aig

.PHONY: equiv-ep-parse
equiv-ep-parse:
	@rm -rf $(EQUIV_EP_PARSE_DIR)
	@mkdir -p $(EQUIV_EP_PARSE_DIR)/old
	@start=$$(date +%s); \
	if git show $(EQUIV_EP_PARSE_REV):rtl/ep/kd_scan_ep_parse.sv \
	        > $(EQUIV_EP_PARSE_DIR)/old/kd_scan_ep_parse.sv \
	   && TMPDIR=/tmp timeout 900 $(YOSYS) -q -l $(EQUIV_EP_PARSE_DIR)/miter.log \
	        -p "$(EQUIV_EP_PARSE_YS)" > /dev/null 2>&1 \
	   && timeout 1800 $(YOSYS_ABC) -c "read_aiger $(EQUIV_EP_PARSE_DIR)/miter.aig; strash; \
	        print_stats; dprove -F 2" > $(EQUIV_EP_PARSE_DIR)/dprove.log 2>&1 \
	   && grep -q "Networks are equivalent" $(EQUIV_EP_PARSE_DIR)/dprove.log; then \
	  echo "  equiv-ep-parse: kd_scan_ep_parse against $(EQUIV_EP_PARSE_REV), ABC dprove -F 2, $$(($$(date +%s) - start)) s"; \
	  echo "PASS equiv-ep-parse"; \
	else \
	  tail -5 $(EQUIV_EP_PARSE_DIR)/miter.log $(EQUIV_EP_PARSE_DIR)/dprove.log 2>/dev/null; \
	  echo "FAIL equiv-ep-parse"; exit 1; \
	fi
