# =============================================================================
# ra.mk : redundancy analyser unit tests and map cross-check
# =============================================================================
# Included from the top-level Makefile; paths are relative to the repository.

BUILD       ?= build
RA_BUILD    ?= $(BUILD)/ra
RA_SEED     ?= 1
# The CI checks run for seconds, so the six benches are compiled
# unoptimized. `make regress` builds them at -Os for the 20,000 maps of
# ra-check.
RA_OPT      ?= -O0
RA_VFLAGS   ?= --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD \
               -CFLAGS $(RA_OPT)
RA_RTL      := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ra_pkg.sv rtl/mbist/kd_ra_bitlist.sv \
               rtl/mbist/kd_ra_alloc.sv rtl/mbist/kd_ra.sv

# name:WIDTH:AW:SPARE_ROWS:SPARE_COLS, as in ra_check.py
RA_CONFIGS  ?= w72a12:72:12:4:2 w144a14:144:14:4:2 w8a6:8:6:4:2 w39a9:39:9:3:1

ra_field     = $(word $(2),$(subst :, ,$(1)))
RA_TB_BINS  := $(foreach c,$(RA_CONFIGS),$(RA_BUILD)/tb_$(call ra_field,$(c),1)/Vtb_kd_ra)

define RA_TB_RULE
$(RA_BUILD)/tb_$(call ra_field,$(1),1)/Vtb_kd_ra: $(RA_RTL) dv/unit/ra/tb_kd_ra.sv
	@mkdir -p $(RA_BUILD)
	verilator $(RA_VFLAGS) $(KD_BUILD_FLAGS) --top-module tb_kd_ra \
	  -GWIDTH=$(call ra_field,$(1),2) -GAW=$(call ra_field,$(1),3) \
	  -GSPARE_ROWS=$(call ra_field,$(1),4) -GSPARE_COLS=$(call ra_field,$(1),5) \
	  --Mdir $(RA_BUILD)/tb_$(call ra_field,$(1),1) -o Vtb_kd_ra \
	  $(RA_RTL) dv/unit/ra/tb_kd_ra.sv > $(RA_BUILD)/build_$(call ra_field,$(1),1).log
endef
$(foreach c,$(RA_CONFIGS),$(eval $(call RA_TB_RULE,$(c))))

$(RA_BUILD)/directed/Vtb_kd_ra_directed: $(RA_RTL) dv/unit/ra/tb_kd_ra_directed.sv $(call kd_cov_src,kd_cov_ra.sv)
	@mkdir -p $(RA_BUILD)
	verilator $(RA_VFLAGS) $(KD_VFLAGS) --top-module tb_kd_ra_directed \
	  --Mdir $(RA_BUILD)/directed -o Vtb_kd_ra_directed \
	  $(RA_RTL) dv/unit/ra/tb_kd_ra_directed.sv $(call kd_cov_src,kd_cov_ra.sv) > $(RA_BUILD)/build_directed.log

$(RA_BUILD)/bitlist/Vtb_kd_ra_bitlist: $(RA_RTL) dv/unit/ra/tb_kd_ra_bitlist.sv
	@mkdir -p $(RA_BUILD)
	verilator $(RA_VFLAGS) --top-module tb_kd_ra_bitlist -GWIDTH=39 \
	  --Mdir $(RA_BUILD)/bitlist -o Vtb_kd_ra_bitlist \
	  $(RA_RTL) dv/unit/ra/tb_kd_ra_bitlist.sv > $(RA_BUILD)/build_bitlist.log

.PHONY: ra-directed ra-bitlist ra-check ra-check-ci ra-lint

ra-directed: $(RA_BUILD)/directed/Vtb_kd_ra_directed
	$(RA_BUILD)/directed/Vtb_kd_ra_directed +seed=$(RA_SEED) $(call kd_cov_run,ra-directed)

ra-bitlist: $(RA_BUILD)/bitlist/Vtb_kd_ra_bitlist
	$(RA_BUILD)/bitlist/Vtb_kd_ra_bitlist +seed=$(RA_SEED)

ra-check: $(RA_TB_BINS)
	@python3 dv/unit/ra/ra_check.py --maps 20000 --seed $(RA_SEED) --build $(RA_BUILD) \
	  > $(RA_BUILD)/check_full.log 2>&1; status=$$?; cat $(RA_BUILD)/check_full.log; \
	  if [ $$status -eq 0 ] && grep -q '^disagreements 0$$' $(RA_BUILD)/check_full.log; \
	  then echo "PASS ra-check seed=$(RA_SEED) maps=20000"; else echo "FAIL ra-check seed=$(RA_SEED) maps=20000"; false; fi

ra-check-ci: $(RA_TB_BINS)
	python3 dv/unit/ra/ra_check.py --maps 1000 --seed $(RA_SEED) --build $(RA_BUILD) \
	  --configs $(subst $(space),$(comma),$(foreach c,$(RA_CONFIGS),$(call ra_field,$(c),1)))

ra-lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD -Wno-SYNCASYNCNET \
	  rtl/pkg/kd_pkg.sv rtl/common/*.sv rtl/pkg/kd_ra_pkg.sv rtl/mbist/kd_ra_bitlist.sv \
	  rtl/mbist/kd_ra_alloc.sv rtl/mbist/kd_ra.sv --top-module kd_ra
	slang --top kd_ra rtl/pkg/kd_pkg.sv rtl/pkg/kd_ra_pkg.sv rtl/mbist/kd_ra_bitlist.sv \
	  rtl/mbist/kd_ra_alloc.sv rtl/mbist/kd_ra.sv

# Suite for `make test`: one PASS or FAIL line per check; the simulators are
# built first so a build error stops the suite without a test verdict
empty :=
space := $(empty) $(empty)
comma := ,
# Checks run by test-ra, and the simulators they need
RA_CHECKS     ?= directed bitlist check
ra_checks_has  = $(filter $(1),$(RA_CHECKS))
RA_CHECK_BINS := $(if $(call ra_checks_has,directed),$(RA_BUILD)/directed/Vtb_kd_ra_directed) \
                 $(if $(call ra_checks_has,bitlist),$(RA_BUILD)/bitlist/Vtb_kd_ra_bitlist) \
                 $(if $(call ra_checks_has,check),$(RA_TB_BINS))

.PHONY: test-ra
test-ra: $(RA_CHECK_BINS)
	$(if $(call ra_checks_has,directed),@if $(MAKE) --no-print-directory ra-directed 2>&1 | tee $(RA_BUILD)/directed.log | grep -q '^TB PASS'; \
	  then echo "PASS ra-directed seed=$(RA_SEED)"; else tail -20 $(RA_BUILD)/directed.log; echo "FAIL ra-directed seed=$(RA_SEED)"; fi)
	$(if $(call ra_checks_has,bitlist),@if $(MAKE) --no-print-directory ra-bitlist 2>&1 | tee $(RA_BUILD)/bitlist.log | grep -q '^TB PASS'; \
	  then echo "PASS ra-bitlist seed=$(RA_SEED)"; else tail -20 $(RA_BUILD)/bitlist.log; echo "FAIL ra-bitlist seed=$(RA_SEED)"; fi)
	$(if $(call ra_checks_has,check),@if $(MAKE) --no-print-directory ra-check-ci 2>&1 | tee $(RA_BUILD)/check.log | grep -q '^disagreements 0$$'; \
	  then echo "PASS ra-check-ci seed=$(RA_SEED)"; else tail -20 $(RA_BUILD)/check.log; echo "FAIL ra-check-ci seed=$(RA_SEED)"; fi)
