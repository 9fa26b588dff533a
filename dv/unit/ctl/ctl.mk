# =============================================================================
# ctl.mk : unit tests of the control path (TAP, register bus, APB, globals)
# =============================================================================
# make -f dv/unit/ctl/ctl.mk ctl-test [SEED=n]   (run from the repository root)

BUILD      ?= build
SEED       ?= 1
CTL_BUILD  ?= $(BUILD)/ctl
VERILATOR  ?= verilator
# Both benches run for seconds, so their C++ is compiled unoptimized. The
# two builds take about 230 CPU-seconds at -Os and 100 at -O0. Verilator's
# gate wire elimination is left out, because it took most of the 41 s of the
# TAP bench's verilation and the C++ it writes without it is no larger.
CTL_VFLAGS  = --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
              --top-module $(1) -Mdir $(CTL_BUILD)/$(1) -o $(1) $(KD_VFLAGS) -fno-gate -CFLAGS -O0
CTL_RTL    := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/kd_sync.sv \
              rtl/common/kd_rst_sync.sv rtl/tap/kd_tap.sv rtl/tap/kd_tap_bridge.sv \
              rtl/regbus/kd_regbus.sv rtl/regbus/kd_apb_slave.sv rtl/regbus/kd_glb_regs.sv \
              $(call kd_cov_src,kd_cov_tap.sv)

.PHONY: ctl-test ctl-tap ctl-regbus ctl-xing ctl-lint

ctl-test: ctl-tap ctl-regbus ctl-xing

define CTL_BUILD_RULE
$(CTL_BUILD)/$(1)/$(1): $(CTL_RTL) dv/unit/ctl/$(1).sv
	@mkdir -p $(CTL_BUILD)
	$(VERILATOR) $(call CTL_VFLAGS,$(1)) $(CTL_RTL) dv/unit/ctl/$(1).sv > $(CTL_BUILD)/$(1).build.log 2>&1 \
	  || (tail -40 $(CTL_BUILD)/$(1).build.log; false)
endef

$(eval $(call CTL_BUILD_RULE,tb_kd_tap))
$(eval $(call CTL_BUILD_RULE,tb_kd_regbus))

ctl-tap: $(CTL_BUILD)/tb_kd_tap/tb_kd_tap
	@$< +seed=$(SEED) $(call kd_cov_run,ctl-tap) > $(CTL_BUILD)/tb_kd_tap.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)" $(CTL_BUILD)/tb_kd_tap.log | head -40; \
	  grep -q "^PASS" $(CTL_BUILD)/tb_kd_tap.log || (echo "FAIL tb_kd_tap (see $(CTL_BUILD)/tb_kd_tap.log)"; false)

ctl-regbus: $(CTL_BUILD)/tb_kd_regbus/tb_kd_regbus
	@$< +seed=$(SEED) $(call kd_cov_run,ctl-regbus) > $(CTL_BUILD)/tb_kd_regbus.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)" $(CTL_BUILD)/tb_kd_regbus.log | head -40; \
	  grep -q "^PASS" $(CTL_BUILD)/tb_kd_regbus.log || (echo "FAIL tb_kd_regbus (see $(CTL_BUILD)/tb_kd_regbus.log)"; false)

# Crossing build: the TAP bench on a Yosys netlist of kd_tap made from the
# RTL at build time, whose flops sample D at a random time in a window the
# bench sets (dv/models/kd_flop_window.sv). It runs the crossing cases only.
# It writes no coverage data, since its kd_tap is a netlist.
CTL_XING_RTL := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/kd_sync.sv \
                rtl/common/kd_rst_sync.sv rtl/tap/kd_tap.sv
CTL_XING_TB  := rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/kd_sync.sv \
                rtl/common/kd_rst_sync.sv rtl/tap/kd_tap_bridge.sv dv/models/kd_flop_window.sv \
                $(CTL_BUILD)/kd_tap_window.v dv/unit/ctl/tb_kd_tap.sv

$(CTL_BUILD)/kd_tap_window.v: $(CTL_XING_RTL) dv/unit/ctl/kd_tap_window.ys
	@mkdir -p $(CTL_BUILD)
	$(YOSYS) -q -l $(CTL_BUILD)/kd_tap_window.log \
	  -p "script dv/unit/ctl/kd_tap_window.ys; write_verilog -noattr $@" > /dev/null \
	  || (tail -20 $(CTL_BUILD)/kd_tap_window.log; false)

$(CTL_BUILD)/tb_kd_tap_xing/tb_kd_tap_xing: $(CTL_XING_TB)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ps/1ps --top-module tb_kd_tap -Mdir $(CTL_BUILD)/tb_kd_tap_xing -o tb_kd_tap_xing \
	  $(KD_BUILD_FLAGS) -fno-gate -CFLAGS -O0 -DKD_TAP_NETLIST $(CTL_XING_TB) \
	  > $(CTL_BUILD)/tb_kd_tap_xing.build.log 2>&1 || (tail -40 $(CTL_BUILD)/tb_kd_tap_xing.build.log; false)

ctl-xing: $(CTL_BUILD)/tb_kd_tap_xing/tb_kd_tap_xing
	@$< +seed=$(SEED) > $(CTL_BUILD)/tb_kd_tap_xing.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)" $(CTL_BUILD)/tb_kd_tap_xing.log | head -40; \
	  grep -q "^PASS" $(CTL_BUILD)/tb_kd_tap_xing.log || (echo "FAIL tb_kd_tap_xing (see $(CTL_BUILD)/tb_kd_tap_xing.log)"; false)

ctl-lint:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD -Wno-SYNCASYNCNET \
	  rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/*.sv rtl/tap/*.sv rtl/regbus/*.sv \
	  --top-module $(TOP)
	slang rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/*.sv rtl/tap/*.sv rtl/regbus/*.sv
