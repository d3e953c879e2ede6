# ============================================================================
# Makefile : lint, test and elaboration of Karratha-RSP
# ============================================================================

BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Shipped builds: top and file list
BUILDS    := kr_rsp:rtl/kr_rsp.f

.PHONY: all lint test elab synth jac_full refine_full refine_avg clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint:
	@set -e; for b in $(BUILDS); do \
	  top=$${b%%:*}; fl=$${b#*:}; \
	  echo "lint verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt --top-module $$top -f $$fl; \
	  echo "lint slang $$top"; \
	  $(SLANG) -q --top $$top -f $$fl; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

test:
	python3 dv/run.py --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  top=$${b%%:*}; fl=$${b#*:}; \
	  echo "elab $$top"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$top.log -p "read_slang -f $$fl --top $$top; \
	    hierarchy -check -top $$top; proc; opt_clean; \
	    check -assert -noinit -nolatches"; \
	done

# ----------------------------------------------------------------------------
# Unit synthesis and timing (make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f)
# ----------------------------------------------------------------------------

synth:
	$(MAKE) -f syn/synth.mk synth BUILD=$(BUILD) UNIT=$(UNIT) \
	  FILELIST="$(FILELIST)" PARAMS="$(PARAMS)"

# ----------------------------------------------------------------------------
# Solver accuracy over the full set of 1,000 matrices
# ----------------------------------------------------------------------------

jac_full:
	python3 dv/jac/run_jac.py --count 1000 --seed 1000 --name full

# Two targets half a beamwidth apart, 500 trials through kr_refine
refine_full:
	python3 dv/refine/run_refine.py --case pair --trials 500 --seed 500

# The same pair between two Doppler bins, without and with DOP_AVG_EN
AVG_TRIALS ?= 500
refine_avg:
	python3 dv/refine/run_refine.py --case avg --trials $(AVG_TRIALS) --seed 600 --name avg

# ----------------------------------------------------------------------------
# Coverage of rtl/ by the unit and top-level tests
# ----------------------------------------------------------------------------

COV_DIR   = $(abspath $(BUILD))/coverage
COV_JOBS ?= 4
COV_REAL := $(shell command -v $(VERILATOR))
COV_LISTS = $(filter-out dv/checks/% dv/model/%,$(wildcard dv/*/tests.txt))

.PHONY: coverage

# Tests run in a copy of the tree, so instrumented models never replace the
# ones that make test builds and reuses. The test timeout is raised because
# the first test of each testbench carries its instrumented build.
coverage:
	rm -rf $(COV_DIR)
	mkdir -p $(COV_DIR)/tree $(COV_DIR)/dat
	tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C $(COV_DIR)/tree
	@status=0; \
	( cd $(COV_DIR)/tree && \
	  PATH=$(CURDIR)/dv/coverage:$$PATH \
	  KR_COVERAGE_VERILATOR=$(COV_REAL) \
	  KR_COVERAGE_DIR=$(COV_DIR)/dat \
	  python3 dv/run.py --jobs $(COV_JOBS) --timeout 3600 --list $(COV_LISTS) \
	  >$(COV_DIR)/tests.log 2>&1 ) || status=1; \
	cat $(COV_DIR)/tests.log; \
	( cd $(COV_DIR)/tree && \
	  verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat && \
	  verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat && \
	  verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat \
	  >/dev/null ) || status=1; \
	python3 dv/coverage/report.py --dat $(COV_DIR)/merged.dat \
	  --info $(COV_DIR)/merged.info --root $(COV_DIR)/tree \
	  --exclusions dv/coverage/exclusions.txt >$(COV_DIR)/report.txt || status=1; \
	cat $(COV_DIR)/report.txt; \
	exit $$status

# ----------------------------------------------------------------------------
# Formal proofs, one entry per SymbiYosys file and task
# ----------------------------------------------------------------------------

SBY         ?= sby
FORMAL_RUNS := ctl/kr_ctl_regs:prove ctl/kr_ctl_sched:control ctl/kr_ctl_sched:descriptor \
               cube/kr_cube_pipe:cells cube/kr_cube_pipe:cells_cover \
               cube/kr_cube_pipe:regions ctl/kr_axi_rob:ids ctl/kr_axi_rob:order \
               ctl/kr_axi_rob:order_cover ctl/kr_axi_mgr:read ctl/kr_axi_mgr:write \
               ctl/kr_axi_mgr:write_cover ctl/kr_axi_mgr:stop ctl/kr_axi_mgr:stop_cover

.PHONY: formal

# A run that fails, times out or returns no status fails the target.
formal:
	@mkdir -p $(BUILD)/formal
	@status=0; for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run#*:}; name=$$(basename $$file)_$$task; \
	  start=$$(date +%s); \
	  if $(SBY) -f formal/$$file.sby -d $(BUILD)/formal/$$name $$task \
	    >$(BUILD)/formal/$$name.log 2>&1; then result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$result $$name $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
