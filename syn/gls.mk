# ============================================================================
# gls.mk : gate-level simulation of a synthesized or laid-out unit
# ============================================================================

BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow
UNIT      ?= kr_cube

PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
LIB_DIR      = $(PLATFORM_DIR)/lib/NLDM
STDCELL_DIR  = $(PLATFORM_DIR)/verilog/stdcell

GLS_DIR     := $(abspath $(BUILD)/gls/$(UNIT))
PNR_NETLIST := $(abspath $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/kr_pnr.v)
SYN_NETLIST := $(abspath $(BUILD)/syn/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v)

# ----------------------------------------------------------------------------
# Unit set-up
# ----------------------------------------------------------------------------

# One row of dv/gls/units.txt: file list, parameters, test, control outputs
GLS_UNITS   = dv/gls/units.txt
gls_field   = $(strip $(shell sed -n 's/^$(UNIT) *|//p' $(GLS_UNITS) | cut -d'|' -f$(1)))

GLS_FILELIST := $(call gls_field,1)
GLS_PARAMS   := $(call gls_field,2)
GLS_TEST     ?= $(call gls_field,3)
GLS_CONTROL  := $(call gls_field,4)
GLS_PART     := $(call gls_field,5)

# The routed netlist when the unit has one, otherwise the synthesis netlist
NETLIST ?= $(if $(wildcard $(PNR_NETLIST)),$(PNR_NETLIST),$(SYN_NETLIST))

# Routed netlists of the hardened units that the netlist instantiates
MACROS         ?=
BLOCK_NETLISTS  = $(foreach m,$(MACROS),$(abspath $(BUILD)/pnr/$(m)/results/asap7/$(m)/base/kr_pnr.v))

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# Cell functions come from the typical Liberty files, because every corner
# has the same logic
GLS_LIBS    = $(LIB_DIR)/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
              $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
              $(LIB_DIR)/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
              $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
              $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
GLS_MACROS  = $(abspath $(wildcard dv/gls/fakeregfile_*.sv dv/gls/fakeram*.sv))
GLS_MODELS  = $(GLS_MACROS) $(abspath dv/gls/kr_gls_sram.sv)
GLS_CELLS   = $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: gls gls_synth gls_test gls_reset gls_unit

gls: gls_test gls_reset

gls_unit:
	@test -n "$(GLS_FILELIST)" || { echo "no row for $(UNIT) in $(GLS_UNITS)"; exit 1; }
	@echo "$(UNIT): netlist $(NETLIST)"

# Synthesis at the size of the table
gls_synth: gls_unit
	$(MAKE) -f syn/synth.mk synth BUILD=$(BUILD) UNIT=$(UNIT) \
	  FILELIST="$(GLS_FILELIST)" PARAMS="$(GLS_PARAMS)"

# The unit's own test on Verilator, with the cells rebuilt from their Liberty
# functions because Verilator cannot read the cell models' primitives.
# dv/build_tb.sh swaps the RTL of the test's file list for the netlist.
# The cells are flattened into the unit before Verilator reads it, because
# that takes about 40 % off the memory of the Verilator build. A hardened
# unit named in MACROS stays one module, which Verilator builds once for all
# of its instances. The netlist of a part (a row marked "part") is renamed
# <unit>_gate and runs beside the RTL of the other instances in its test.
gls_test: gls_unit $(NETLIST) $(BLOCK_NETLISTS)
	@mkdir -p $(GLS_DIR)
	yosys -q -l $(GLS_DIR)/cells.log -p " \
	  $(foreach lib,$(GLS_LIBS),read_liberty -overwrite -ignore_miss_func $(lib);) \
	  read_verilog -sv -lib $(GLS_MACROS); \
	  read_verilog $(NETLIST) $(BLOCK_NETLISTS); \
	  hierarchy -check -top $(UNIT); \
	  $(foreach m,$(MACROS),setattr -mod -set keep_hierarchy 1 $(m);) \
	  flatten; \
	  opt_clean -purge; \
	  $(if $(GLS_PART),rename $(UNIT) $(UNIT)_gate;) \
	  write_verilog -noattr $(GLS_DIR)/$(UNIT)_cells.v"
	printf '%s\n' +define+KR_GLS $(if $(GLS_PART),+define+KR_GLS_PART) $(GLS_MODELS) \
	  $(GLS_DIR)/$(UNIT)_cells.v > $(GLS_DIR)/netlist.f
	@command="$$(sed -n 's/^$(GLS_TEST) *| *//p' dv/*/tests.txt)"; \
	  test -n "$$command" || { echo "test $(GLS_TEST) not found"; exit 1; }; \
	  echo "$$command"; \
	  KR_GLS_SOURCES=$(GLS_DIR)/netlist.f /usr/bin/time -v -o $(GLS_DIR)/test_time.txt \
	    sh -c "$$command" > $(GLS_DIR)/test.log 2>&1; \
	  status=$$?; tail -3 $(GLS_DIR)/test.log; \
	  grep -E 'Elapsed|Maximum resident' $(GLS_DIR)/test_time.txt; \
	  test $$status = 0 && grep -q '^PASS' $(GLS_DIR)/test.log && \
	    ! grep -q -e '^%Error' -e 'Assertion failed' $(GLS_DIR)/test.log

# Reset from an all-unknown state on Icarus with the platform's cell models
gls_reset: gls_unit $(NETLIST) $(BLOCK_NETLISTS)
	@mkdir -p $(GLS_DIR)
	python3 dv/gls/reset_tb.py --netlist $(NETLIST) --top $(UNIT) \
	  --control "$(GLS_CONTROL)" --out $(GLS_DIR)/tb_gls_reset.sv
	/usr/bin/time -v -o $(GLS_DIR)/reset_time.txt \
	  iverilog -g2012 -gno-specify -o $(GLS_DIR)/reset.vvp -s tb_gls_reset \
	  $(GLS_MODELS) $(GLS_CELLS) $(NETLIST) $(BLOCK_NETLISTS) $(GLS_DIR)/tb_gls_reset.sv \
	  > $(GLS_DIR)/reset_build.log 2>&1 || { tail -20 $(GLS_DIR)/reset_build.log; exit 1; }
	/usr/bin/time -v -o $(GLS_DIR)/reset_run_time.txt \
	  vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1; tail -4 $(GLS_DIR)/reset.log
	@grep -h -E 'Elapsed|Maximum resident' $(GLS_DIR)/reset_time.txt $(GLS_DIR)/reset_run_time.txt
	@grep -q '^SIM-OK' $(GLS_DIR)/reset.log

$(PNR_NETLIST) $(SYN_NETLIST) $(BLOCK_NETLISTS):
	@echo "missing netlist $@: run make gls_synth UNIT=$(UNIT) or make pnr, or set NETLIST"
	@exit 1
