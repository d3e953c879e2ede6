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

.PHONY: all lint test elab synth pnr pnr_check gls gls_synth gls_test gls_reset jac_full refine_full refine_avg precision_512 perf full \
        full_mant mant_overlap_full precision_mant refine_mant clean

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
	  FILELIST="$(FILELIST)" PARAMS="$(PARAMS)" MACROS="$(MACROS)" \
	  $(if $(HIER),HIER=$(HIER)) $(if $(CACHE),CACHE=$(CACHE))

# ----------------------------------------------------------------------------
# Unit layout and its check (make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f)
# ----------------------------------------------------------------------------

pnr pnr_check:
	$(MAKE) -f syn/pnr.mk $@ BUILD=$(BUILD) UNIT=$(UNIT) \
	  FILELIST="$(FILELIST)" PARAMS="$(PARAMS)" MACROS="$(MACROS)" \
	  $(if $(ABSTRACT),ABSTRACT=$(ABSTRACT)) $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

# Gate-level run of one unit from its row of dv/gls/units.txt
# (make gls_synth UNIT=kr_snap, then make gls UNIT=kr_snap), and another
# test of the unit on the same netlist with GLS_TEST=<test>
gls gls_synth gls_test gls_reset:
	$(MAKE) -f syn/gls.mk $@ BUILD=$(BUILD) UNIT=$(UNIT) MACROS="$(MACROS)" \
	  $(if $(NETLIST),NETLIST=$(abspath $(NETLIST))) $(if $(GLS_TEST),GLS_TEST=$(GLS_TEST))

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
# Default frame and full-size frames at the top level (outside CI)
# ----------------------------------------------------------------------------

# Power-map precision at Nr 512 on the shared top-level build
precision_512:
	python3 dv/top/top_review.py precision_512

# Default frame on the shared top-level build: model check, record limit,
# processing budget
perf:
	python3 dv/top/top_large.py perf

# Full-size build (NR_MAX 2048, ND_MAX 512, one thread, no coverage) in build/top/full:
# ingress at Nd 512 beside a Doppler pass, and one Nr 2048, Nd 512, T 12 frame.
# Both print their cycle count and rate every million cycles.
full:
	python3 -u dv/top/top_large.py full_ingress
	python3 -u dv/top/top_large.py full_frame

# The full-size frame with its cube stored at M = 8
full_mant:
	python3 -u dv/top/top_large.py full_frame_m8

# Design review C5 at Nd 512: an acquiring M = 12 frame beside an M = 16
# Doppler pass on the full-size build
mant_overlap_full:
	python3 -u dv/top/top_compress.py overlap_full

# ----------------------------------------------------------------------------
# Cube compression characterisation at M = 16, 12 and 8 (outside CI)
# ----------------------------------------------------------------------------

# Precision scenes on the model, then on the top-level RTL
precision_mant:
	python3 dv/top/top_mant_precision.py model
	python3 dv/top/top_mant_precision.py rtl

# Two targets half a beamwidth apart, 500 trials, snapshot through the cube
refine_mant:
	python3 dv/refine/run_refine_mant.py --trials 500 --seed 700

# ----------------------------------------------------------------------------
# Coverage of rtl/ by the unit and top-level tests
# ----------------------------------------------------------------------------

.PHONY: coverage

# Every simulation of make test is built with coverage points, and the last
# entry of the test list merges their data and checks the target. This target
# is the same run with the report printed at the end.
coverage:
	@status=0; python3 dv/run.py --jobs $(JOBS) || status=1; \
	cat $(BUILD)/coverage/report.txt || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Formal proofs, one entry per SymbiYosys file and task
# ----------------------------------------------------------------------------

SBY         ?= sby
FORMAL_RUNS := ctl/kr_ctl_regs:prove ctl/kr_ctl_sched:control ctl/kr_ctl_sched:descriptor \
               cube/kr_cube_pipe:beats cube/kr_cube_pipe:beats_full \
               cube/kr_cube_pipe:cells cube/kr_cube_pipe:cells_cover \
               cube/kr_cube_pipe:regions cube/kr_cube_pipe:cells_full \
               cube/kr_cube_pipe:regions_full ctl/kr_axi_rob:ids ctl/kr_axi_rob:order \
               ctl/kr_axi_rob:order_cover ctl/kr_axi_mgr:read ctl/kr_axi_mgr:write \
               ctl/kr_axi_mgr:write_cover ctl/kr_axi_mgr:stop ctl/kr_axi_mgr:stop_cover \
               ctl/kr_axi_rob:delivery_order ctl/kr_axi_rob:delivery_time \
               ctl/kr_axi_rob:delivery_order_4id_2beat ctl/kr_axi_rob:delivery_time_4id_2beat

.PHONY: formal formal_full

# Proofs outside CI, too slow for the formal and test targets: cube
# addressing at Nr 2048, Nd 512 for T above 4 (the counts with one run per T)
# and the reorder delivery proofs at 4 IDs
FORMAL_FULL_RUNS := $(foreach t,5 6 7 8 9 10 11 12,cube/kr_cube_pipe:beats_full_t$(t)) \
                    $(foreach t,5 6 7 8 9 10 11 12,cube/kr_cube_pipe:cells_full_t$(t)) \
                    cube/kr_cube_pipe:regions_full_t1_12 \
                    ctl/kr_axi_rob:delivery_order_4id ctl/kr_axi_rob:delivery_time_4id

# A run that fails, times out or returns no status fails the target.
define run_proofs
	@mkdir -p $(BUILD)/formal
	@status=0; for run in $(1); do \
	  file=$${run%%:*}; task=$${run#*:}; name=$$(basename $$file)_$$task; \
	  start=$$(date +%s); \
	  if $(SBY) -f formal/$$file.sby -d $(BUILD)/formal/$$name $$task \
	    >$(BUILD)/formal/$$name.log 2>&1; then result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$result $$name $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status
endef

formal:
	$(call run_proofs,$(FORMAL_RUNS))

formal_full:
	$(call run_proofs,$(FORMAL_FULL_RUNS))

clean:
	rm -rf $(BUILD)
