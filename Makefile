# ============================================================================
# Makefile : lint, test and elaboration of Karratha-RSP
# ============================================================================

BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Shipped builds: top and file list
BUILDS    := kr_rsp:rtl/kr_rsp.f kr_jac:rtl/jac/kr_jac_unit.f

.PHONY: all lint test elab synth jac_full clean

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

clean:
	rm -rf $(BUILD)
