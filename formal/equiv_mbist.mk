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
EQUIV_MBIST_NEW = $(shell cat rtl/kd_top.f) formal/kd_mbist_ctrl_idle.sv

# The present controller sits in a wrapper that holds the scheduler idle and
# keeps the register bus off MEM_SEL. MEM_SEL starts at its reset value, all
# ones, because from zero the present form refuses a CTRL start written
# before the first reset. Every other flop starts at zero.
EQUIV_MBIST_GATE = \
  read_slang -D SYNTHESIS -D $(1) $(EQUIV_MBIST_NEW) --top kd_mbist_ctrl_idle; \
  hierarchy -top kd_mbist_ctrl_idle; proc; flatten; opt_clean; \
  setundef -init -one w:*mem_sel_r %ci1:+\$$dff[Q]

EQUIV_MBIST_AIG = \
  memory_map; opt -fast; techmap; opt -fast; dffunmap; async2sync; \
  setundef -undriven -zero; setundef -init -zero; aigmap; opt_clean

# Acknowledge lemma on the wrapper alone, proved by PDR
EQUIV_MBIST_LEMMA_YS = \
  $(call EQUIV_MBIST_GATE,KD_EQUIV_LEMMA_ASSERT); delete -output o:*; opt_clean; \
  $(EQUIV_MBIST_AIG); write_aiger $(EQUIV_MBIST_DIR)/lemma.aig

# Miter with the lemma as a constraint. Every input is free from the first
# cycle on, reset included. Signal correspondence under the constraint must
# reduce the miter output to a constant.
EQUIV_MBIST_YS = \
  read_slang -D SYNTHESIS $(EQUIV_MBIST_OLD) --top kd_mbist_ctrl; \
  hierarchy -top kd_mbist_ctrl; proc; flatten; opt_clean; rename kd_mbist_ctrl gold; \
  design -stash gold; \
  $(call EQUIV_MBIST_GATE,KD_EQUIV_LEMMA_ASSUME); rename kd_mbist_ctrl_idle gate; \
  design -stash gate; \
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; \
  miter -equiv -flatten gold gate miter; hierarchy -top miter; \
  $(EQUIV_MBIST_AIG); write_aiger $(EQUIV_MBIST_DIR)/miter.aig

.PHONY: equiv-mbist
equiv-mbist:
	@rm -rf $(EQUIV_MBIST_DIR)
	@mkdir -p $(EQUIV_MBIST_DIR)/old
	@start=$$(date +%s); \
	if git show $(EQUIV_MBIST_REV):rtl/mbist/kd_mbist_ctrl.sv > $(EQUIV_MBIST_DIR)/old/kd_mbist_ctrl.sv \
	   && git show $(EQUIV_MBIST_REV):rtl/mbist/kd_mbist_ctrl_seq.sv \
	        > $(EQUIV_MBIST_DIR)/old/kd_mbist_ctrl_seq.sv \
	   && TMPDIR=/tmp timeout 900 $(YOSYS) -q -l $(EQUIV_MBIST_DIR)/lemma.log \
	        -p "$(EQUIV_MBIST_LEMMA_YS)" > /dev/null 2>&1 \
	   && (cd $(EQUIV_MBIST_DIR) && timeout 900 $(YOSYS_ABC) -c "read_aiger lemma.aig; strash; \
	        print_stats; pdr -T 600" > pdr.log 2>&1) \
	   && grep -q "^Property proved" $(EQUIV_MBIST_DIR)/pdr.log \
	   && echo "  equiv-mbist: acknowledge lemma proved, $$(($$(date +%s) - start)) s" \
	   && TMPDIR=/tmp timeout 900 $(YOSYS) -q -l $(EQUIV_MBIST_DIR)/miter.log \
	        -p "$(EQUIV_MBIST_YS)" > /dev/null 2>&1 \
	   && (cd $(EQUIV_MBIST_DIR) && timeout 1800 $(YOSYS_ABC) -c "read_aiger miter.aig; strash; \
	        print_stats; scorr -c; print_stats; fold; dprove -F 2" > dprove.log 2>&1) \
	   && grep -q -e "^Networks are equivalent" -e "^UNSATISFIABLE" $(EQUIV_MBIST_DIR)/dprove.log; then \
	  echo "  equiv-mbist: kd_mbist_ctrl, scheduler idle, against $(EQUIV_MBIST_REV), ABC scorr -c and dprove -F 2, $$(($$(date +%s) - start)) s"; \
	  echo "PASS equiv-mbist"; \
	else \
	  tail -5 $(EQUIV_MBIST_DIR)/lemma.log $(EQUIV_MBIST_DIR)/pdr.log $(EQUIV_MBIST_DIR)/miter.log \
	    $(EQUIV_MBIST_DIR)/dprove.log 2>/dev/null; \
	  echo "FAIL equiv-mbist"; exit 1; \
	fi
