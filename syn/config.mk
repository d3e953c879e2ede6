# ============================================================================
# config.mk : OpenROAD flow design settings for one unit
# ============================================================================

# KR_UNIT, KR_SOURCES, KR_PARAMS, KR_SYN_DIR, KR_BLOCKS and KR_BLOCK_HOME
# come from syn/synth.mk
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

# Yosys sizes its thread pools by the machine's cores unless limited
export YOSYS_MAX_THREADS      = $(NUM_CORES)

# ----------------------------------------------------------------------------
# Hierarchical synthesis
# ----------------------------------------------------------------------------

# With HIER=1 each module above SYNTH_MINIMUM_KEEP_SIZE gate equivalents
# stays a module and is mapped once. slang normally elaborates a copy of a
# module per instance, so instance caching is turned on to give identical
# instances one module. Instance caching is experimental in the slang front
# end, and CACHE=0 turns it off.
ifeq ($(KR_HIER),1)
export SYNTH_HIERARCHICAL     = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000
ifneq ($(KR_CACHE),0)
export SYNTH_SLANG_ARGS       = --disable-instance-caching=false
endif
endif

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------

KR_REGFILES                   = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
KR_FAKERAMS                   = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 \
                                fakeram_256x64 fakeram7_256x32 fakeram7_128x64
KR_MACROS                     = $(KR_REGFILES) $(KR_FAKERAMS)
KR_RAM_LIBS                   = $(foreach m,$(KR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY        = fake.*
export MACRO_PLACE_HALO       = 2 2

# ----------------------------------------------------------------------------
# Hardened units
# ----------------------------------------------------------------------------

# Units named in KR_BLOCKS were laid out by an earlier make pnr with
# ABSTRACT=1. They are black boxes in synthesis, and their abstract LEF,
# Liberty per corner and GDS are read from that run.
KR_BLOCK_VIEWS                = $(foreach m,$(KR_BLOCKS),$(KR_BLOCK_HOME)/$(m)/results/$(PLATFORM)/$(m)/base/$(m))
export SYNTH_BLACKBOXES       = $(KR_BLOCKS)
export ADDITIONAL_LEFS        = $(foreach m,$(KR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef) \
                                $(addsuffix .lef,$(KR_BLOCK_VIEWS))
export ADDITIONAL_LIBS        = $(KR_RAM_LIBS) $(addsuffix _WC.lib,$(KR_BLOCK_VIEWS))
export ADDITIONAL_GDS         = $(foreach m,$(KR_BLOCKS),$(KR_BLOCK_HOME)/$(m)/results/$(PLATFORM)/$(m)/base/6_final.gds)

# A unit hardened with ABSTRACT=1 routes on M2 to M5 only and brings its
# supply out on M5, so the parent's M6 straps pass over it and connect. Its
# pin sides come from syn/<unit>_pins.tcl where that file exists.
ifneq ($(KR_ABSTRACT),)
export PDN_TCL                = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER      = M5
export IO_CONSTRAINTS         = $(wildcard $(KR_SYN_DIR)/$(KR_UNIT)_pins.tcl)
export CORE_UTILIZATION      ?= 30
endif

# A parent of hardened units takes the platform's grid for blocks, with the
# register files added, and places its blocks from syn/<unit>_macros.tcl
# where that file exists. Its utilisation counts the blocks, which fill most
# of the core.
ifneq ($(KR_BLOCKS),)
export PDN_TCL                = $(KR_SYN_DIR)/pdn_blocks.tcl
export MACRO_PLACEMENT_TCL    = $(wildcard $(KR_SYN_DIR)/$(KR_UNIT)_macros.tcl)
export CORE_UTILIZATION      ?= 60
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(KR_RAM_LIBS) $(addsuffix _BC.lib,$(KR_BLOCK_VIEWS))

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

export CORE_UTILIZATION      ?= 40
export CORE_ASPECT_RATIO     ?= 1
export CORE_MARGIN           ?= 2
export PLACE_DENSITY         ?= 0.60
