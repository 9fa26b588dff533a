# =============================================================================
# config.mk : ORFS synthesis configuration for one shipped top
# =============================================================================
# Driven by syn/synth.mk. Inputs from the environment:
#   KD_ROOT    repository root
#   KD_TOP     top module name
#   KD_FLIST   file list (paths relative to KD_ROOT, // comments allowed)
#   KD_RUN     run name, the ORFS design nickname (one folder per configuration)
#   KD_PARAMS  top parameters as "NAME VALUE ..." pairs, empty for defaults

export PLATFORM         = asap7
export DESIGN_NAME      = $(KD_TOP)
export DESIGN_NICKNAME  = $(KD_RUN)

export VERILOG_FILES    = $(addprefix $(KD_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's|//.*||' $(KD_FLIST))))
export VERILOG_INCLUDE_DIRS = $(KD_ROOT)/rtl/top
export VERILOG_DEFINES  = -D KD_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(KD_PARAMS)

# Clock target: 384 MHz, slow corner
export SDC_FILE         = $(KD_ROOT)/syn/kd.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2604
export CORNER           = WC

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export ADDER_MAP_FILE   :=

# RAM macros tiled by rtl/common/kd_ram_1p.sv and kd_ram_1r1w.sv
KD_MACROS               = fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(KD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(KD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
