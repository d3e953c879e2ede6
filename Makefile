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

.PHONY: all lint test elab clean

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

clean:
	rm -rf $(BUILD)
