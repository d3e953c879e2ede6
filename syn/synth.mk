# ============================================================================
# synth.mk : unit synthesis and timing through the OpenROAD flow
# ============================================================================

PARAMS    ?=
MACROS    ?=
HIER      ?=
CACHE     ?=
BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# File lists nest with "-f" and name files from the repository root. slang
# reads all files at once, so sorting only removes repeats.
kr_expand = $(foreach word,$(subst -f ,-f:,$(file <$(1))),$(if $(filter -f:%,$(word)),$(call kr_expand,$(patsubst -f:%,%,$(word))),$(word)))

# Macro models under rtl/common/sim are for simulation only. Synthesis reads
# the platform cells from their Liberty files instead.
KR_SOURCES := $(abspath $(filter-out rtl/common/sim/%,$(sort $(foreach list,rtl/common/common.f $(FILELIST),$(call kr_expand,$(list))))))
KR_SYN_DIR := $(abspath syn)
KR_WORK    := $(abspath $(BUILD)/syn/$(UNIT))

export KR_UNIT       = $(UNIT)
export KR_SOURCES
export KR_SYN_DIR
export KR_PARAMS     = $(PARAMS)
export KR_BLOCKS     = $(MACROS)
export KR_HIER       = $(HIER)
export KR_CACHE      = $(CACHE)
export KR_BLOCK_HOME = $(abspath $(BUILD)/pnr)
export TMPDIR        = /tmp

# Abstract views of the hardened units named in MACROS
KR_VIEWS      = $(foreach m,$(MACROS),$(addprefix $(KR_BLOCK_HOME)/$(m)/results/asap7/$(m)/base/,$(m).lef $(m)_WC.lib $(m)_BC.lib))
KR_MISSING    = $(filter-out $(wildcard $(KR_VIEWS)),$(KR_VIEWS))
KR_VIEW_CHECK = test -z "$(KR_MISSING)" || { echo "FAIL missing $(KR_MISSING):" \
	"run make pnr UNIT=<macro> FILELIST=<.f> ABSTRACT=1 first"; exit 1; }

ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(KR_SYN_DIR)/config.mk WORK_HOME=$(KR_WORK)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: synth
synth:
	@test -n "$(UNIT)" -a -n "$(FILELIST)" || \
	  { echo "usage: make synth UNIT=<top> FILELIST=<.f> [PARAMS=\"NAME VALUE\"] [MACROS=<units>] [HIER=1 [CACHE=0]]"; exit 1; }
	@$(KR_VIEW_CHECK)
	$(ORFS) clean_synth
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(KR_SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=kr_timing
