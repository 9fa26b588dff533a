# =============================================================================
# config.mk : ORFS layout configuration for one block
# =============================================================================
# Driven by syn/pnr/pnr.mk with KD_ROOT, KD_TOP, KD_FLIST, KD_RUN, KD_PARAMS
# and KD_UTIL in the environment.

export PLATFORM             = asap7
export DESIGN_NAME          = $(KD_TOP)
export DESIGN_NICKNAME      = $(KD_RUN)

export VERILOG_FILES        = $(addprefix $(KD_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's|//.*||' $(KD_FLIST))))
export VERILOG_INCLUDE_DIRS = $(KD_ROOT)/rtl/top
export VERILOG_DEFINES      = -D KD_ASAP7_MACROS
export VERILOG_TOP_PARAMS   = $(KD_PARAMS)
export SDC_FILE             = $(KD_ROOT)/syn/pnr/kd_pnr.sdc

# Front end
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=
export ABC_CLOCK_PERIOD_IN_PS = 2604

# RAM macros tiled by kd_ram_1p and kd_ram_1r1w
KD_MACROS                   = fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS      = $(foreach m,$(KD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(KD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# Corners: setup at WC, hold at BC
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION     = $(if $(KD_UTIL),$(KD_UTIL),40)
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Repair margins (ps). Hold is fixed with a little room because the
# post-route parasitics differ from the global-route estimate it is fixed on.
export SETUP_SLACK_MARGIN   = 0
export HOLD_SLACK_MARGIN    = $(if $(KD_HOLD),$(KD_HOLD),15)
