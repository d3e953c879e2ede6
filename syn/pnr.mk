# ============================================================================
# pnr.mk : unit layout through the OpenROAD flow
# ============================================================================

include syn/synth.mk

# Layout runs keep their own work folder, so a synthesis run never clears one
KR_WORK   := $(abspath $(BUILD)/pnr/$(UNIT))
KR_REPORT  = $(KR_WORK)/reports/asap7/$(UNIT)/base

ORFS_PNR   = $(ORFS) $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: pnr pnr_check
pnr:
	@test -n "$(UNIT)" -a -n "$(FILELIST)" || \
	  { echo "usage: make pnr UNIT=<top> FILELIST=<.f> [PARAMS=\"NAME VALUE\"]"; exit 1; }
	$(ORFS_PNR) clean_all
	$(ORFS_PNR) synth
	$(ORFS_PNR) floorplan
	$(ORFS_PNR) place
	$(ORFS_PNR) cts
	$(ORFS_PNR) route
	$(MAKE) -f syn/pnr.mk pnr_check BUILD=$(BUILD) UNIT=$(UNIT) FILELIST="$(FILELIST)" PARAMS="$(PARAMS)"

# Extraction, timing and the pass/fail check of a routed run
pnr_check:
	rm -f $(KR_REPORT)/kr_pnr_*
	$(ORFS_PNR) run RUN_SCRIPT=$(KR_SYN_DIR)/pnr_report.tcl RUN_LOG_NAME_STEM=kr_pnr
	python3 $(KR_SYN_DIR)/pnr_check.py $(KR_REPORT)
