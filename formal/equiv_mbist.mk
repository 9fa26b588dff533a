# =============================================================================
# equiv_mbist.mk : March controller against its single-module form
# =============================================================================
# make equiv-mbist [EQUIV_MBIST_REV=<commit>]

YOSYS_ABC       ?= yosys-abc
EQUIV_MBIST_REV ?= 807babf47b234060b2452390526facba7caa9c9f
EQUIV_MBIST_DIR := $(BUILD)/equiv-mbist

# The old controller reads the current packages and common blocks
EQUIV_MBIST_OLD = $(filter-out rtl/mbist/kd_mbist_ctrl%,$(shell cat rtl/kd_top.f)) \
                  $(EQUIV_MBIST_DIR)/old/kd_mbist_ctrl.sv $(EQUIV_MBIST_DIR)/old/kd_mbist_ctrl_seq.sv
EQUIV_MBIST_NEW = $(shell cat rtl/kd_top.f)

# Both copies of every flop start at zero and every input is free from the
# first cycle on, reset included. dprove must close the miter by induction.
EQUIV_MBIST_YS = \
  read_slang -D SYNTHESIS $(EQUIV_MBIST_OLD) --top kd_mbist_ctrl; \
  hierarchy -top kd_mbist_ctrl; proc; flatten; opt_clean; rename kd_mbist_ctrl gold; \
  design -stash gold; \
  read_slang -D SYNTHESIS $(EQUIV_MBIST_NEW) --top kd_mbist_ctrl; \
  hierarchy -top kd_mbist_ctrl; proc; flatten; opt_clean; rename kd_mbist_ctrl gate; \
  design -stash gate; \
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; \
  miter -equiv -flatten gold gate miter; hierarchy -top miter; \
  memory_map; opt -fast; techmap; opt -fast; dffunmap; async2sync; \
  setundef -undriven -zero; setundef -init -zero; aigmap; opt_clean; \
  write_aiger $(EQUIV_MBIST_DIR)/miter.aig

.PHONY: equiv-mbist
equiv-mbist:
	@rm -rf $(EQUIV_MBIST_DIR)
	@mkdir -p $(EQUIV_MBIST_DIR)/old
	@start=$$(date +%s); \
	if git show $(EQUIV_MBIST_REV):rtl/mbist/kd_mbist_ctrl.sv > $(EQUIV_MBIST_DIR)/old/kd_mbist_ctrl.sv \
	   && git show $(EQUIV_MBIST_REV):rtl/mbist/kd_mbist_ctrl_seq.sv \
	        > $(EQUIV_MBIST_DIR)/old/kd_mbist_ctrl_seq.sv \
	   && TMPDIR=/tmp timeout 900 $(YOSYS) -q -l $(EQUIV_MBIST_DIR)/miter.log \
	        -p "$(EQUIV_MBIST_YS)" > /dev/null 2>&1 \
	   && timeout 1800 $(YOSYS_ABC) -c "read_aiger $(EQUIV_MBIST_DIR)/miter.aig; strash; \
	        print_stats; dprove -F 2" > $(EQUIV_MBIST_DIR)/dprove.log 2>&1 \
	   && grep -q "Networks are equivalent" $(EQUIV_MBIST_DIR)/dprove.log; then \
	  echo "  equiv-mbist: kd_mbist_ctrl against $(EQUIV_MBIST_REV), ABC dprove -F 2, $$(($$(date +%s) - start)) s"; \
	  echo "PASS equiv-mbist"; \
	else \
	  tail -5 $(EQUIV_MBIST_DIR)/miter.log $(EQUIV_MBIST_DIR)/dprove.log 2>/dev/null; \
	  echo "FAIL equiv-mbist"; exit 1; \
	fi
