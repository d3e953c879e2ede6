# ============================================================================
# pnr.mk : unit layout through the OpenROAD flow
# ============================================================================

include syn/synth.mk

# Layout runs keep their own work folder, so a synthesis run never clears one
KR_WORK     := $(abspath $(BUILD)/pnr/$(UNIT))
KR_REPORT    = $(KR_WORK)/reports/asap7/$(UNIT)/base
KR_RESULTS   = $(KR_WORK)/results/asap7/$(UNIT)/base

ORFS_PNR     = $(ORFS) $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

export KR_ABSTRACT = $(ABSTRACT)

# The kr_cube run peaked at 12.4 GB of memory, which bounds every database it
# writes, so 20 GB holds one run and leaves room for the other jobs writing
# to the same disk during its hours.
KR_FREE_GB  ?= 20

# Large files of a finished run. The routed and final databases, the
# netlists for make gls and the abstract views stay, with every report, log
# and SDC file.
KR_BULKY     = *.odb *.def *.rtlil *.guide *.mod *.gds
KR_KEEP      = 5_route.odb 6_final.odb 6_final.gds

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: pnr pnr_check pnr_clean
pnr:
	@test -n "$(UNIT)" -a -n "$(FILELIST)" || \
	  { echo "usage: make pnr UNIT=<top> FILELIST=<.f> [PARAMS=\"NAME VALUE\"]" \
	    "[MACROS=<units>] [ABSTRACT=1]"; exit 1; }
	@$(KR_VIEW_CHECK)
	@mkdir -p $(BUILD)
	@free=$$(df -Pk $(BUILD) | awk 'NR == 2 { print int($$4 / 1048576) }'); \
	test -n "$$free" || { echo "FAIL cannot read the free space of $(BUILD)"; exit 1; }; \
	test "$$free" -ge $(KR_FREE_GB) || { echo "FAIL $$free GB free on the file system" \
	  "of $(BUILD), a layout run needs $(KR_FREE_GB) GB"; exit 1; }
	$(ORFS_PNR) clean_all
	$(ORFS_PNR) synth
	$(ORFS_PNR) run RUN_SCRIPT=$(KR_SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=kr_timing
	$(ORFS_PNR) floorplan
	$(ORFS_PNR) place
	$(ORFS_PNR) cts
	$(ORFS_PNR) route
	$(if $(ABSTRACT),$(ORFS_PNR) generate_abstract)
	@status=0; \
	$(MAKE) -f syn/pnr.mk pnr_check BUILD=$(BUILD) UNIT=$(UNIT) FILELIST="$(FILELIST)" \
	  PARAMS="$(PARAMS)" MACROS="$(MACROS)" ABSTRACT="$(ABSTRACT)" || status=1; \
	$(MAKE) -f syn/pnr.mk pnr_clean BUILD=$(BUILD) UNIT=$(UNIT) || status=1; \
	exit $$status

# Extraction, timing and the pass/fail check of a routed run
pnr_check:
	rm -f $(KR_REPORT)/kr_pnr_*
	$(ORFS_PNR) run RUN_SCRIPT=$(KR_SYN_DIR)/pnr_report.tcl RUN_LOG_NAME_STEM=kr_pnr
	python3 $(KR_SYN_DIR)/pnr_check.py $(KR_REPORT)

pnr_clean:
	@test -d $(KR_RESULTS) || { echo "FAIL no results folder $(KR_RESULTS)"; exit 1; }
	rm -f $(filter-out $(addprefix $(KR_RESULTS)/,$(KR_KEEP)),$(wildcard $(addprefix $(KR_RESULTS)/,$(KR_BULKY))))
	du -sh $(KR_WORK)
