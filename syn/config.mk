# ============================================================================
# config.mk : OpenROAD flow design settings for one unit
# ============================================================================

# KR_UNIT, KR_SOURCES, KR_PARAMS and KR_SYN_DIR come from syn/synth.mk
export PLATFORM               = asap7
export DESIGN_NAME            = $(KR_UNIT)
export DESIGN_NICKNAME        = $(KR_UNIT)
export VERILOG_FILES          = $(KR_SOURCES)
export VERILOG_TOP_PARAMS     = $(KR_PARAMS)
export SDC_FILE               = $(KR_SYN_DIR)/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export VERILOG_DEFINES        = -D KR_SYN_FAKERAM
export SYNTH_CANONICALIZE_TCL = $(KR_SYN_DIR)/rom_map.tcl
export NUM_CORES              = 2
export ADDER_MAP_FILE         =

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------

KR_REGFILES                   = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
KR_FAKERAMS                   = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 \
                                fakeram_256x64 fakeram7_256x32 fakeram7_128x64
KR_MACROS                     = $(KR_REGFILES) $(KR_FAKERAMS)
export ADDITIONAL_LEFS        = $(foreach m,$(KR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS        = $(foreach m,$(KR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY        = fake.*
export MACRO_PLACE_HALO       = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

export CORE_UTILIZATION      ?= 40
export CORE_ASPECT_RATIO     ?= 1
export CORE_MARGIN           ?= 2
export PLACE_DENSITY         ?= 0.60
