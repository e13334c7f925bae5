# =============================================================================
# netlist.mk : gate-level checks of the synthesized small build
# =============================================================================

IVERILOG        ?= iverilog
VVP             ?= vvp
ASAP7_VERILOG   ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell

NETLIST_BUILD   := small
NETLIST_PARAMS  := $(call slang_params,$(NETLIST_BUILD))
NETLIST_DIR      = $(abspath $(BUILD))/netlist-synth
NETLIST_V        = $(NETLIST_DIR)/sst_top.v

# The slice's arrays, the L1s and the other units are mapped one at a time,
# as in the unit runs, because ABC does not finish on the flattened slice.
NETLIST_KEEP    := sst_l1_tlb sst_xbar sst_walker_pool sst_shootdown_ring sst_regs sst_axi_port \
                   sst_l2_array sst_inval_engine sst_l2_mshr sst_l2_ctx_table

# The flat small build needs more memory than a unit run, and 8 GiB is the
# share of this machine that one synthesis may take.
NETLIST_MEMORY_KB := 8388608

# stock ASAP7 cell models, read by Icarus as they are
NETLIST_CELLS  := $(addprefix $(ASAP7_VERILOG)/,asap7sc7p5t_AO_RVT_TT_201020.v \
                  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v)
NETLIST_MACROS := $(wildcard rtl/common/sst_ram_macro_*.sv)

.PHONY: netlist-synth netlist-cells netlist-test netlist-test-compile netlist-xstart

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
netlist-synth: $(NETLIST_V)

$(NETLIST_V): SYN_OUT = $(NETLIST_DIR)
$(NETLIST_V): $(shell cat $(RTL_F)) $(RTL_F) syn/synth.tcl syn/map.tcl
	@test -d "$(ASAP7_LIBS)" || { echo "ASAP7 libraries not found, set FLOW_HOME"; exit 1; }
	$(syn_unpack_libs)
	ulimit -v $(NETLIST_MEMORY_KB); \
	SYN_TOP=sst_top SYN_OUT=$(SYN_OUT) SYN_ABC_DELAY=$(SYN_ABC_DELAY_DEFAULT) \
	  SYN_KEEP_MODULES="$(NETLIST_KEEP)" SYN_REPORT_MODULES= \
	  SYN_SOURCES="-f $(RTL_F) $(NETLIST_PARAMS)" \
	  SYN_LIBS="$(addprefix $(SYN_OUT)/lib/,$(addsuffix .lib,$(WC_LIB_NAMES)))" \
	  SYN_MACRO_LIBS="$(addprefix $(SYN_OUT)/lib/,$(addsuffix .lib,$(MACRO_NAMES)))" \
	  SYN_SEQ_LIB=$(SYN_OUT)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  FLOW_HOME=$(FLOW_HOME) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(SYN_OUT)/yosys.log -c syn/synth.tcl
	@grep -m1 -E "^ +[0-9]+ +.* cells$$" $(SYN_OUT)/synth_stat.txt

# The netlist's top is renamed, so that a wrapper of the RTL top's name can
# carry its parameters for tb_top.
$(NETLIST_DIR)/sst_top_netlist.v: $(NETLIST_V)
	sed 's/^module sst_top(/module sst_top_netlist(/' $< > $@
	@test "$$(grep -c '^module sst_top_netlist(' $@)" -eq 1 || { echo "netlist top not found in $<"; exit 1; }

# -----------------------------------------------------------------------------
# Cell models
# -----------------------------------------------------------------------------
# Verilator takes about 1.4 kB of C++ from a stock cell model, so for
# netlist-test every cell of the netlist is written out inline as the logic
# function and flop of its Liberty description. Each cell type is first
# written as a module and run beside its stock model in Icarus on random
# inputs, and the inline netlist is only built once they agree.
NETLIST_LIBS      = $(addprefix $(NETLIST_DIR)/lib/,$(addsuffix .lib,$(WC_LIB_NAMES)))
NETLIST_CELL_DIR  = $(NETLIST_DIR)/cells
NETLIST_CELLS_V   = $(NETLIST_DIR)/sst_top_cells.v
NETLIST_TIME     ?= /usr/bin/time

$(NETLIST_CELL_DIR)/pass: $(NETLIST_DIR)/sst_top_netlist.v scripts/liberty_cells.py
	@mkdir -p $(NETLIST_CELL_DIR)
	@rm -f $@
	python3 scripts/liberty_cells.py --prefix lib_ --bench $(NETLIST_CELL_DIR)/tb_liberty_cells.sv \
	  $(NETLIST_CELL_DIR)/lib_cells.v $< $(NETLIST_LIBS)
	@$(IVERILOG) -g2012 -o $(NETLIST_CELL_DIR)/sim.vvp -s tb_liberty_cells $(NETLIST_CELL_DIR)/tb_liberty_cells.sv \
	  $(NETLIST_CELL_DIR)/lib_cells.v $(NETLIST_CELLS) > $(NETLIST_CELL_DIR)/build.log 2>&1 \
	  || { tail -20 $(NETLIST_CELL_DIR)/build.log; echo BUILD FAILED; exit 1; }
	@$(VVP) -n $(NETLIST_CELL_DIR)/sim.vvp > $(NETLIST_CELL_DIR)/run.log 2>&1; \
	  status=$$?; grep -E "^(ERROR|RESULT|STATS)" $(NETLIST_CELL_DIR)/run.log | head -24; \
	  test $$status -eq 0 && grep -q "RESULT: PASS liberty_cells" $(NETLIST_CELL_DIR)/run.log
	@touch $@

netlist-cells: $(NETLIST_CELL_DIR)/pass
	@$(PASS)

$(NETLIST_CELLS_V): $(NETLIST_DIR)/sst_top_netlist.v scripts/liberty_cells.py $(NETLIST_CELL_DIR)/pass
	python3 scripts/liberty_cells.py --inline $@ $< $(NETLIST_LIBS)

# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------
# tb_top runs one listed test of the small build against the netlist. The
# bound checkers watch RTL internals and are left out, so the result rests on
# the testbench's reference model and its port checks.
#
# Verilator's DFG pass puts the netlist's logic into a few functions that no
# output split divides, and gcc then needs several GB for each, so DFG is off
# and the gate pass is on. Functions are split at 5,000 statements. The C++ is
# compiled at -O0, which takes less than half the time of -O1. GNU time gives
# the peak of Verilator and of the largest compiler process.
NETLIST_TEST      := regs_domains
NETLIST_TEST_DIR   = $(BUILD)/netlist-test
NETLIST_SIM_FLAGS  = $(VERILATE_FLAGS) -fno-dfg --output-split 20000 --output-split-cfuncs 5000 \
                     --verilate-jobs $(TOP_JOBS) -CFLAGS -I$(abspath sw)

$(NETLIST_TEST_DIR)/sim: $(NETLIST_CELLS_V) dv/netlist/netlist.f $(NETLIST_MACROS) dv/netlist/sst_top_gate.sv \
                         $(filter-out +%,$(shell cat $(TOP_TB_F))) $(TOP_TB_F) $(wildcard dv/tb/*.svh) sw/sst_regs.h
	@rm -rf $(NETLIST_TEST_DIR) && mkdir -p $(NETLIST_TEST_DIR)
	@$(NETLIST_TIME) -o $(NETLIST_TEST_DIR)/verilate.time -f "%e s, %M kB" \
	  $(VERILATOR) $(NETLIST_SIM_FLAGS) $(call verilator_params,$(NETLIST_BUILD)) --Mdir $(NETLIST_TEST_DIR) \
	  -f dv/netlist/netlist.f $(NETLIST_CELLS_V) -f $(TOP_TB_F) --top-module tb_top -o sim \
	  > $(NETLIST_TEST_DIR)/build.log 2>&1 || { tail -40 $(NETLIST_TEST_DIR)/build.log; echo BUILD FAILED; exit 1; }
	@echo "netlist-test: verilated in $$(cat $(NETLIST_TEST_DIR)/verilate.time)"
	@$(NETLIST_TIME) -o $(NETLIST_TEST_DIR)/compile.time -f "%e s, %M kB" \
	  $(MAKE) --no-print-directory netlist-test-compile \
	  >> $(NETLIST_TEST_DIR)/build.log 2>&1 || { tail -40 $(NETLIST_TEST_DIR)/build.log; echo BUILD FAILED; exit 1; }
	@echo "netlist-test: compiled in $$(cat $(NETLIST_TEST_DIR)/compile.time)"

netlist-test-compile:
	$(call sim_make,$(NETLIST_TEST_DIR),tb_top,-O0,-j$(TOP_JOBS))

netlist-test: $(NETLIST_TEST_DIR)/sim
	@$(NETLIST_TIME) -o $(NETLIST_TEST_DIR)/run.time -f "%e s, %M kB" \
	$(NETLIST_TEST_DIR)/sim +verilator+rand+reset+2 +verilator+seed+$(call top_seed,$(NETLIST_TEST)) \
	  +TEST=$(NETLIST_TEST) +SEED=$(call top_seed,$(NETLIST_TEST)) > $(NETLIST_TEST_DIR)/$(NETLIST_TEST).log 2>&1; \
	  status=$$?; grep -E "^(ERROR|RESULT|STATS)" $(NETLIST_TEST_DIR)/$(NETLIST_TEST).log | head -40; \
	  echo "netlist-test: $(NETLIST_TEST) ran in $$(cat $(NETLIST_TEST_DIR)/run.time)"; \
	  test $$status -eq 0 && grep -q "RESULT: PASS $(NETLIST_TEST)" $(NETLIST_TEST_DIR)/$(NETLIST_TEST).log
	@$(PASS)

# -----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# -----------------------------------------------------------------------------
# Nothing is initialised, so every flop and macro word starts at X, and the
# stock cell models keep X through their gates.
NETLIST_XSTART_DIR = $(BUILD)/netlist-xstart

netlist-xstart: $(NETLIST_DIR)/sst_top_netlist.v
	@mkdir -p $(NETLIST_XSTART_DIR)
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -o $(NETLIST_XSTART_DIR)/sim.vvp -s tb_netlist_xstart dv/netlist/tb_netlist_xstart.sv \
	  $(NETLIST_MACROS) $(NETLIST_CELLS) \
	  $(NETLIST_DIR)/sst_top_netlist.v > $(NETLIST_XSTART_DIR)/build.log 2>&1 \
	  || { tail -40 $(NETLIST_XSTART_DIR)/build.log; echo BUILD FAILED; exit 1; }; \
	echo "netlist-xstart: compiled in $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	$(VVP) -n $(NETLIST_XSTART_DIR)/sim.vvp > $(NETLIST_XSTART_DIR)/run.log 2>&1; \
	  status=$$?; grep -E "^(ERROR|RESULT)" $(NETLIST_XSTART_DIR)/run.log | head -60; \
	  echo "netlist-xstart: ran in $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 && grep -q "RESULT: PASS netlist_xstart" $(NETLIST_XSTART_DIR)/run.log
	@$(PASS)
