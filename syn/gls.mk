# ============================================================================
# gls.mk : gate-level simulation of a laid-out unit
# ============================================================================

BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow
UNIT      ?= kr_cube

PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
LIB_DIR      = $(PLATFORM_DIR)/lib/NLDM
STDCELL_DIR  = $(PLATFORM_DIR)/verilog/stdcell

GLS_DIR     := $(abspath $(BUILD)/gls/$(UNIT))
NETLIST     ?= $(abspath $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/kr_pnr.v)

# ----------------------------------------------------------------------------
# Units with a gate-level set-up
# ----------------------------------------------------------------------------

GLS_TESTS_kr_cube = dv/cube/tests.txt
GLS_TEST_kr_cube  = cube_layout
GLS_TB_kr_cube    = tb_kr_cube
GLS_RESET_kr_cube = tb_kr_cube_reset

GLS_TEST ?= $(GLS_TEST_$(UNIT))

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
GLS_MACROS  = $(abspath $(wildcard dv/gls/fakeregfile_*.sv))
GLS_CELLS   = $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v
GLS_PKG     = $(abspath rtl/pkg/kr_pkg.sv)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: gls gls_test gls_reset

gls: gls_test gls_reset

# The unit's own test on Verilator, with the cells rebuilt from their Liberty
# functions because Verilator cannot read the cell models' primitives
gls_test: $(NETLIST)
	@test -n "$(GLS_TB_$(UNIT))" || { echo "no gate-level set-up for $(UNIT)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	yosys -q -l $(GLS_DIR)/cells.log -p " \
	  $(foreach lib,$(GLS_LIBS),read_liberty -overwrite -ignore_miss_func $(lib);) \
	  read_verilog -sv $(GLS_MACROS); \
	  blackbox fakeregfile_*; \
	  read_verilog $(NETLIST); \
	  hierarchy -check -top $(UNIT); \
	  write_verilog -noattr $(GLS_DIR)/$(UNIT)_cells.v"
	printf '%s\n' +define+KR_GLS $(GLS_PKG) $(GLS_MACROS) $(GLS_DIR)/$(UNIT)_cells.v \
	  $(abspath dv/cube/$(GLS_TB_$(UNIT)).sv) > $(GLS_DIR)/gls.f
	@command="$$(sed -n 's/^$(GLS_TEST) *| *//p' $(GLS_TESTS_$(UNIT)))"; \
	  test -n "$$command" || { echo "test $(GLS_TEST) not found"; exit 1; }; \
	  echo "$$command --name gls --filelist $(GLS_DIR)/gls.f"; \
	  $$command --name gls --filelist $(GLS_DIR)/gls.f > $(GLS_DIR)/test.log 2>&1; \
	  status=$$?; tail -3 $(GLS_DIR)/test.log; exit $$status

# Reset from an all-unknown state on Icarus with the platform's cell models
gls_reset: $(NETLIST)
	@test -n "$(GLS_RESET_$(UNIT))" || { echo "no gate-level set-up for $(UNIT)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	iverilog -g2012 -gno-specify -o $(GLS_DIR)/reset.vvp -s $(GLS_RESET_$(UNIT)) \
	  $(GLS_PKG) $(GLS_MACROS) $(GLS_CELLS) $(NETLIST) dv/gls/$(GLS_RESET_$(UNIT)).sv \
	  > $(GLS_DIR)/reset_build.log 2>&1 || { tail -20 $(GLS_DIR)/reset_build.log; exit 1; }
	vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1; tail -4 $(GLS_DIR)/reset.log
	@grep -q '^SIM-OK' $(GLS_DIR)/reset.log

$(NETLIST):
	@echo "missing netlist $(NETLIST): run make pnr UNIT=$(UNIT) first, or set NETLIST"
	@exit 1
