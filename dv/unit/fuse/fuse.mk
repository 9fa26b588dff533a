# =============================================================================
# fuse.mk : fuse controller unit tests
# =============================================================================

FUSE_TESTS := boot_apply boot_crc lifecycle program lc_lock lc_lock_fail regs prog_block prog_block_crc \
              boot_overrun prog_changed prog_void boot_void status_poll reset_recover
FUSE_SEEDS := 1 7

FUSE_BIN := $(BUILD)/fuse/obj/Vtb_fuse

# The 30 runs take about 40 seconds in all, half of it in reset_recover, so
# the C++ is compiled unoptimized
FUSE_VFLAGS := $(SIM_FLAGS) $(KD_VFLAGS) -CFLAGS -O0

$(FUSE_BIN): rtl/pkg/kd_pkg.sv rtl/pkg/kd_fuse_pkg.sv $(RTL_COMMON) $(wildcard rtl/fuse/*.sv) dv/ref/kd_fuse_ref_pkg.sv \
             dv/models/kd_efuse_model.sv dv/unit/fuse/tb_fuse.sv
	@mkdir -p $(BUILD)/fuse
	$(VERILATOR) $(FUSE_VFLAGS) --top-module tb_fuse -Mdir $(BUILD)/fuse/obj $^ > $(BUILD)/fuse/build.log 2>&1 \
	  || (tail -30 $(BUILD)/fuse/build.log; exit 1)

.PHONY: test-fuse
test-fuse: $(FUSE_BIN)
	@for t in $(FUSE_TESTS); do for s in $(FUSE_SEEDS); do \
	  $(FUSE_BIN) +test=$$t +seed=$$s $(call kd_cov_run,fuse-$$t-$$s) | grep -E '^(PASS|FAIL|ERROR)' || echo "FAIL fuse_$$t seed=$$s no-result"; \
	done; done
