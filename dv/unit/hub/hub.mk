# =============================================================================
# hub.mk : unit tests of pattern fetch, network root and response sink
# =============================================================================

HUB_ROOT  := .
HUB_BUILD := $(BUILD)/hub

HUB_RTL := $(addprefix $(HUB_ROOT)/rtl/, \
  pkg/kd_pkg.sv pkg/kd_net_pkg.sv \
  common/kd_fifo.sv common/kd_skid.sv common/kd_ram_1r1w.sv \
  net/kd_pfetch_unpack.sv net/kd_pfetch.sv net/kd_net_root.sv \
  net/kd_rsp_sink.sv net/kd_net_hub.sv)
HUB_TB := $(addprefix $(HUB_ROOT)/dv/unit/hub/, \
  tb_hub_pkg.sv tb_hub_axi_slave.sv tb_hub_router_sink.sv tb_kd_net_hub.sv) \
  $(call kd_cov_src,kd_cov_net.sv kd_cov_rsp.sv)

HUB_TESTS ?= regs fetch order mask error format lock sink rsp_bad_count rsp_len_wrap reset perf sched
HUB_SEEDS ?= 1 2

HUB_LINT_WAIVE := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD -Wno-SYNCASYNCNET

.PHONY: hub-lint hub-build test-hub

hub-lint:
	verilator --lint-only -Wall $(HUB_LINT_WAIVE) --top-module kd_net_hub $(HUB_RTL)
	slang --top kd_net_hub $(HUB_RTL)

$(HUB_BUILD)/obj/Vtb_kd_net_hub: $(HUB_RTL) $(HUB_TB)
	mkdir -p $(HUB_BUILD)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(KD_VFLAGS) \
	  --top-module tb_kd_net_hub --Mdir $(HUB_BUILD)/obj \
	  $(KD_OPT_CFLAGS) $(HUB_RTL) $(HUB_TB) > $(HUB_BUILD)/build.log 2>&1 \
	  || (tail -40 $(HUB_BUILD)/build.log; exit 1)

hub-build: $(HUB_BUILD)/obj/Vtb_kd_net_hub

test-hub: hub-build
	@fail=0; \
	for t in $(HUB_TESTS); do for s in $(HUB_SEEDS); do \
	  log=$(HUB_BUILD)/$$t.$$s.log; \
	  if $(HUB_BUILD)/obj/Vtb_kd_net_hub +TEST=$$t +SEED=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	       $(call kd_cov_run,hub-$$t-$$s) > $$log 2>&1 && grep -q "^PASS $$t" $$log; then \
	    echo "PASS hub-$$t.seed$$s"; grep -h "^perf:" $$log || true; \
	  else \
	    echo "FAIL hub-$$t.seed$$s (see $$log)"; fail=1; \
	  fi; \
	done; done; \
	exit $$fail
