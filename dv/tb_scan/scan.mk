# =============================================================================
# scan.mk : whole-quadrant scan data path tests
# =============================================================================
# From the repository root:
#   make -f dv/tb_scan/scan.mk test-scan [SCAN_SEEDS="1 2"]
#   make -f dv/tb_scan/scan.mk scan-long [SCAN_PLUSARGS=+phases]
#   make -f dv/tb_scan/scan.mk perf-net
#   make -f dv/tb_scan/scan.mk perf-comp
#   make -f dv/tb_scan/scan.mk scan-lbist | lbist-field [LBIST_FIELD_SEEDS="1 2 3"]
#   make -f dv/tb_scan/scan.mk perf-lbist [PERF_LBIST_SEEDS=1]

BUILD      ?= build
VERILATOR  ?= verilator
PYTHON     ?= python3
SCAN_DIR   ?= $(BUILD)/vscan
SCAN_SEEDS ?= 1
SCAN_TESTS := matrix deliver axi_err fetch_dest_mask rsp_drop bcast_read inline_read tlr \
              format send_stop
SCAN_COMP_TESTS := comp_bcast comp_mode comp_mixed comp_sizes comp_axi_err comp_frame comp_lock \
              comp_reset_func comp_reset_por comp_reset_tap comp_encode perf_comp_short
SCAN_LBIST_TESTS := lbist_bcast lbist_subset lbist_stop lbist_lock lbist_reset lbist_por \
              lbist_trst lbist_tlr lbist_continue lbist_field perf_lbist_short
LBIST_FIELD_SEEDS ?= 1 2 3
PERF_LBIST_SEEDS  ?= 1
# Extra run options, for example +phases for the phase trace
SCAN_PLUSARGS     ?=

SCAN_BIN   := $(SCAN_DIR)/obj/Vkd_scan_tb
SCAN_ENC   := $(SCAN_DIR)/comp_encode.txt
SCAN_RTL   := $(shell cat rtl/kd_top.f) rtl/pkg/kd_ep_pkg.sv rtl/common/kd_link_rx.sv \
              rtl/net/kd_net_router.sv \
              $(filter-out rtl/ep/kd_scan_ep.sv,$(sort $(wildcard rtl/ep/*.sv))) \
              rtl/ep/kd_scan_ep.sv
SCAN_DV    := dv/ref/kd_ref_pkg.sv dv/ref/kd_comp_ref_pkg.sv dv/ref/kd_lbist_ref_pkg.sv \
              dv/tb/kd_asm_pkg.sv dv/tb/kd_apb_bfm.sv \
              dv/tb/kd_jtag_bfm.sv dv/tb/kd_quad_harness.sv dv/models/kd_efuse_model.sv \
              dv/tb_scan/kd_scan_ref_pkg.sv dv/tb_scan/kd_axi_mem_bfm.sv \
              dv/tb_scan/kd_scan_core_model.sv dv/tb_scan/kd_link_throttle.sv \
              dv/tb_scan/kd_scan_phase_mon.sv dv/tb_scan/kd_scan_tb.sv $(call kd_cov_src,$(COV_TOP_BINDS) kd_cov_ep.sv kd_cov_ep_lbist.sv)
SCAN_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
              -Wno-style -Wno-MULTIDRIVEN -O2 --x-assign unique --x-initial unique \
              -MAKEFLAGS "OPT_SLOW=-O0 OPT_GLOBAL=-O0 OPT_FAST=-O0" --output-groups 8 \
              -Irtl/top -Idv/tb -Idv/tb_scan --top-module kd_scan_tb $(KD_VFLAGS) \
              $(addprefix -y ,$(sort $(dir $(wildcard rtl/*/*.sv))))

$(SCAN_BIN): $(SCAN_RTL) $(SCAN_DV) dv/tb_scan/kd_scan_tests.svh dv/tb_scan/kd_scan_comp_tests.svh \
            dv/tb_scan/kd_scan_lbist_tests.svh dv/tb/kd_test_case.svh
	@mkdir -p $(SCAN_DIR)
	$(BIG_BUILD_PREFIX) $(VERILATOR) $(SCAN_FLAGS) -Mdir $(SCAN_DIR)/obj $(SCAN_RTL) $(SCAN_DV) \
	  > $(SCAN_DIR)/build.log 2>&1 || (tail -40 $(SCAN_DIR)/build.log; exit 1)

# Three patterns encoded by the NumPy encoder for the comp_encode test
$(SCAN_ENC): dv/comp/kd_comp_encode.py
	@mkdir -p $(SCAN_DIR)
	@$(PYTHON) dv/comp/kd_comp_encode.py --ci 4 --w 8 --e 64 --l 1000 --patterns 3 \
	  --out $@ --name comp-encode-quad > $(SCAN_DIR)/comp_encode.log 2>&1 \
	  || (cat $(SCAN_DIR)/comp_encode.log; rm -f $@; exit 1)

# One line per run: the PASS or FAIL line of the log, or FAIL when none
define scan_run
	$(SCAN_BIN) +test=$(1) +seed=$(2) +verilator+seed+$(2) +verilator+rand+reset+2 \
	  +encoded=$(SCAN_ENC) $(SCAN_PLUSARGS) \
	  $(call kd_cov_run,scan-$(1)-$(2)) > $(SCAN_DIR)/$(1).$(2).log 2>&1; \
	grep -E '^(PASS|FAIL)' $(SCAN_DIR)/$(1).$(2).log | tail -1 | grep . \
	  || echo "FAIL $(1) seed=$(2) no-result"
endef

.PHONY: test-scan scan-long perf-net perf-comp scan-build scan-lbist perf-lbist lbist-field
scan-build: $(SCAN_BIN)

test-scan: $(SCAN_BIN) $(SCAN_ENC)
	@for t in $(SCAN_TESTS) $(SCAN_COMP_TESTS) $(SCAN_LBIST_TESTS); do for s in $(SCAN_SEEDS); do \
	  $(call scan_run,$$t,$$s); \
	done; done

# Every LBIST quadrant test, the full throughput case included
scan-lbist: $(SCAN_BIN)
	@for t in $(SCAN_LBIST_TESTS) perf_lbist; do for s in $(SCAN_SEEDS); do \
	  $(call scan_run,$$t,$$s); \
	done; done

perf-lbist: $(SCAN_BIN)
	@for s in $(PERF_LBIST_SEEDS); do \
	  echo "command: $(SCAN_BIN) +test=perf_lbist +seed=$$s +verilator+seed+$$s"; \
	  $(call scan_run,perf_lbist,$$s); \
	  grep '^PERF_LBIST' $(SCAN_DIR)/perf_lbist.$$s.log; \
	done

lbist-field: $(SCAN_BIN)
	@for s in $(LBIST_FIELD_SEEDS); do $(call scan_run,lbist_field,$$s); done

scan-long: $(SCAN_BIN)
	@$(call scan_run,long,1)

perf-net: $(SCAN_BIN)
	@echo "command: $(SCAN_BIN) +test=perf +seed=1 +verilator+seed+1"
	@$(call scan_run,perf,1)
	@grep '^UTIL' $(SCAN_DIR)/perf.1.log

perf-comp: $(SCAN_BIN)
	@echo "command: $(SCAN_BIN) +test=perf_comp +seed=1 +verilator+seed+1"
	@$(call scan_run,perf_comp,1)
	@grep '^SHIFT_UTIL' $(SCAN_DIR)/perf_comp.1.log
