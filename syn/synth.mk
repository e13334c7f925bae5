# =============================================================================
# synth.mk : unit synthesis and timing at the ASAP7 slow corner
# =============================================================================

STA          ?= sta
ASAP7_LIBS   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner, RVT
WC_LIB_NAMES := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                asap7sc7p5t_SEQ_RVT_SS_nldm_220123

# fast corner for hold, used when every library is present
BC_LIB_NAMES := $(subst _SS_,_FF_,$(WC_LIB_NAMES))
BC_LIB_FOUND := $(foreach lib,$(BC_LIB_NAMES),$(firstword $(wildcard $(ASAP7_LIBS)/$(lib).lib.gz $(ASAP7_LIBS)/$(lib).lib)))
ifneq ($(words $(BC_LIB_FOUND)),$(words $(BC_LIB_NAMES)))
BC_LIB_NAMES :=
endif

# 1R1W register-file macros behind sst_ram_1r1w
MACRO_NAMES  := fakeregfile_128x64 \
                fakeregfile_64x64 \
                fakeregfile_32x46

# Yosys and OpenSTA are capped at 6 GiB each
SYN_MEMORY_KB := 6291456

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# Listed smallest first. Every unit is built at its full default size.
SYN_UNITS := regs ring axi xbar l1 pool slice

SYN_TOP_regs    := sst_regs
SYN_TOP_ring    := sst_shootdown_ring
SYN_TOP_axi     := sst_axi_port
SYN_TOP_xbar    := sst_xbar
SYN_TOP_l1      := sst_l1_tlb
SYN_TOP_pool    := sst_walker_pool
SYN_TOP_slice   := sst_l2_slice

SYN_PARAMS_regs  := -G N_CORES=16 -G N_SLICES=4 -G N_WALKERS=8
SYN_PARAMS_ring  := -G N_CORES=16 -G N_SLICES=4
SYN_PARAMS_axi   := -G N_WALKERS=8
SYN_PARAMS_xbar  := -G N_CORES=16 -G N_SLICES=4
SYN_PARAMS_l1    := -G N_SLICES=4
SYN_PARAMS_pool  := -G N_SLICES=4 -G N_WALKERS=8
SYN_PARAMS_slice :=

# Submodules mapped one at a time (name prefixes), by default none. A unit
# that keeps some also prints their cells, flops and macros.
SYN_KEEP_slice := sst_l2_array sst_inval_engine sst_l2_mshr sst_l2_ctx_table

# Units whose synthesis also prints cells and flops per module, counted in
# generic gates on a separate run that keeps the hierarchy
SYN_REPORT_MODULES_l1 := yes

# Outputs whose receiver asks a hold margin, buffered after mapping
SYN_HOLD_PORTS_regs := s_apb_*
SYN_HOLD_PORTS_axi  := m_axi_*

# ABC delay target in ps, the period unless a unit sets its own
SYN_ABC_DELAY_DEFAULT := 2500

# no model of the crossbar, whose port-to-port logic takes hours to extract
SYN_NETLIST_UNITS := xbar

SYN_CHECKS := $(addprefix synth-,$(SYN_UNITS))

.PHONY: synth synth-table synth-top timing-l1 sim-ram-macros $(SYN_CHECKS)

# -----------------------------------------------------------------------------
# Per-unit synthesis and timing
# -----------------------------------------------------------------------------
# Timed before placement with ideal clocks and no wire load. Reset paths are
# left out, because the reset net is not yet buffered. A unit fails when any
# path has less than SYN_MARGIN ps of setup slack.
SYN_MARGIN ?= 250

# Units run one after another, because the larger ones need several
# gigabytes each. Every unit is run even after one fails.
synth:
	@failed=""; \
	for unit in $(SYN_UNITS) top; do \
	  $(MAKE) --no-print-directory BUILD=$(BUILD) synth-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory BUILD=$(BUILD) synth-table; \
	if [ -n "$$failed" ]; then echo "synthesis or timing failed:$$failed"; exit 1; fi
	@$(PASS)

# Setup slack per group at the slow corner, the worst path that starts or
# ends at a unit model, and the worst hold slack at each corner.
synth-table:
	@printf '%-6s %8s %10s %6s %9s %9s %9s %9s %9s %9s %9s %s\n' unit cells area macros \
	  in2reg reg2reg reg2out in2out boxes "hold ss" "hold ff" result
	@for unit in $(SYN_UNITS) top; do \
	  dir=$(BUILD)/synth-$$unit; \
	  if [ -f $$dir/table.txt ]; then cat $$dir/table.txt; \
	  elif [ -d $$dir ]; then printf '%-6s %s\n' $$unit "no result, synthesis or timing stopped (see $$dir)"; \
	  else printf '%-6s %s\n' $$unit "not run"; fi; \
	done
	@for unit in $(SYN_UNITS) top; do \
	  grep -h "FAILED" $(BUILD)/synth-$$unit/summary.txt 2>/dev/null | sed "s/^ */$$unit: /"; \
	done; true

# same as synth-l1
timing-l1: synth-l1

# a fresh output folder with the libraries of both corners and the macros
define syn_unpack_libs
@rm -rf $(SYN_OUT) && mkdir -p $(SYN_OUT)/lib
@for lib in $(WC_LIB_NAMES) $(BC_LIB_NAMES) $(MACRO_NAMES); do \
  if [ -f $(ASAP7_LIBS)/$$lib.lib.gz ]; then gzip -dc $(ASAP7_LIBS)/$$lib.lib.gz; \
  else cat $(ASAP7_LIBS)/$$lib.lib; fi > $(SYN_OUT)/lib/$$lib.lib || exit 1; \
done
endef

$(SYN_CHECKS) synth-top: SYN_OUT = $(abspath $(BUILD))/$@
$(SYN_CHECKS) synth-top: SYN_LIB_FILES = $(addprefix $(SYN_OUT)/lib/,$(addsuffix .lib,$(WC_LIB_NAMES)))
$(SYN_CHECKS) synth-top: SYN_MACRO_FILES = $(addprefix $(SYN_OUT)/lib/,$(addsuffix .lib,$(MACRO_NAMES)))
$(SYN_CHECKS) synth-top: SYN_FAST_FILES = $(if $(BC_LIB_NAMES),$(addprefix $(SYN_OUT)/lib/,$(addsuffix .lib,$(BC_LIB_NAMES))) $(SYN_MACRO_FILES))
$(SYN_CHECKS): synth-%:
	@test -n "$(SYN_TOP_$*)" || { echo "unknown unit $*"; exit 1; }
	@test -d "$(ASAP7_LIBS)" || { echo "ASAP7 libraries not found, set FLOW_HOME"; exit 1; }
	$(syn_unpack_libs)
	ulimit -v $(SYN_MEMORY_KB); \
	SYN_TOP=$(SYN_TOP_$*) SYN_OUT=$(SYN_OUT) \
	  SYN_ABC_DELAY=$(or $(SYN_ABC_DELAY_$*),$(SYN_ABC_DELAY_DEFAULT)) \
	  SYN_KEEP_MODULES="$(SYN_KEEP_$*)" SYN_HOLD_PORTS="$(SYN_HOLD_PORTS_$*)" SYN_REPORT_MODULES="$(SYN_REPORT_MODULES_$*)" \
	  SYN_SOURCES="-f $(RTL_F) $(SYN_PARAMS_$*)" \
	  SYN_LIBS="$(SYN_LIB_FILES)" SYN_MACRO_LIBS="$(SYN_MACRO_FILES)" \
	  SYN_SEQ_LIB=$(SYN_OUT)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  FLOW_HOME=$(FLOW_HOME) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(SYN_OUT)/yosys.log -c syn/synth.tcl
	@test -z "$(SYN_REPORT_MODULES_$*)" || awk -f syn/module_table.awk $(SYN_OUT)/module_stat.txt
	ulimit -v $(SYN_MEMORY_KB); \
	SYN_UNIT=$* SYN_TOP=$(SYN_TOP_$*) SYN_OUT=$(SYN_OUT) SYN_SDC=syn/sst.sdc SYN_MARGIN=$(SYN_MARGIN) \
	  SYN_LIBS="$(SYN_LIB_FILES) $(SYN_MACRO_FILES)" SYN_FAST_LIBS="$(SYN_FAST_FILES)" \
	  SYN_WRITE_MODEL=$(if $(filter $*,$(SYN_NETLIST_UNITS)),no,yes) \
	  $(STA) -no_init -no_splash -exit syn/timing.tcl > $(SYN_OUT)/sta.log 2>&1 \
	  || { tail -20 $(SYN_OUT)/sta.log; exit 1; }
	$(if $(SYN_KEEP_$*),@cat $(SYN_OUT)/module_cells.txt)
	@tail -1 $(SYN_OUT)/sta.log
	@$(PASS)

# -----------------------------------------------------------------------------
# Top with black-boxed units
# -----------------------------------------------------------------------------
# Only the top's own logic is synthesized and every unit is a black box. In
# timing, a unit is the model that OpenSTA extracted in its own run, one per
# corner, or its own mapped netlist for the units of SYN_NETLIST_UNITS, so
# every path between units and ports is timed with the units' own delays.
# The unit runs must come first.
SYN_PARAMS_top  := -G N_CORES=16 -G N_SLICES=4 -G N_WALKERS=8
SYN_BOX_UNITS   := regs ring axi xbar l1 pool slice
SYN_MODEL_UNITS := $(filter-out $(SYN_NETLIST_UNITS),$(SYN_BOX_UNITS))

synth-top: SYN_MODEL_SLOW = $(foreach unit,$(SYN_MODEL_UNITS),$(abspath $(BUILD))/synth-$(unit)/$(SYN_TOP_$(unit))_slow.lib)
synth-top: SYN_MODEL_FAST = $(if $(BC_LIB_NAMES),$(foreach unit,$(SYN_MODEL_UNITS),$(abspath $(BUILD))/synth-$(unit)/$(SYN_TOP_$(unit))_fast.lib))
synth-top: SYN_UNIT_NETLISTS = $(foreach unit,$(SYN_NETLIST_UNITS),$(abspath $(BUILD))/synth-$(unit)/$(SYN_TOP_$(unit)).v)
synth-top:
	@test -d "$(ASAP7_LIBS)" || { echo "ASAP7 libraries not found, set FLOW_HOME"; exit 1; }
	@for model in $(SYN_MODEL_SLOW) $(SYN_MODEL_FAST); do \
	  test -f $$model || { echo "unit model $$model missing, run its synth-<unit> first"; exit 1; }; \
	done
	@for netlist in $(SYN_UNIT_NETLISTS); do \
	  test -f $$netlist || { echo "unit netlist $$netlist missing, run its synth-<unit> first"; exit 1; }; \
	done
	$(syn_unpack_libs)
	ulimit -v $(SYN_MEMORY_KB); \
	SYN_OUT=$(SYN_OUT) \
	  SYN_ABC_DELAY=$(or $(SYN_ABC_DELAY_top),$(SYN_ABC_DELAY_DEFAULT)) \
	  SYN_SOURCES="-f $(RTL_F)" SYN_TOP_PARAMS="$(SYN_PARAMS_top)" \
	  SYN_BOXES="$(foreach unit,$(SYN_BOX_UNITS),$(SYN_TOP_$(unit)) {$(SYN_PARAMS_$(unit))})" \
	  SYN_LIBS="$(SYN_LIB_FILES)" SYN_MACRO_LIBS="$(SYN_MACRO_FILES)" \
	  SYN_SEQ_LIB=$(SYN_OUT)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  FLOW_HOME=$(FLOW_HOME) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(SYN_OUT)/yosys.log -c syn/synth_top.tcl
	ulimit -v $(SYN_MEMORY_KB); \
	SYN_UNIT=top SYN_TOP=sst_top SYN_OUT=$(SYN_OUT) SYN_SDC=syn/sst.sdc SYN_MARGIN=$(SYN_MARGIN) \
	  SYN_LIBS="$(SYN_LIB_FILES) $(SYN_MACRO_FILES)" SYN_FAST_LIBS="$(SYN_FAST_FILES)" \
	  SYN_MODEL_SLOW_LIBS="$(SYN_MODEL_SLOW)" SYN_MODEL_FAST_LIBS="$(SYN_MODEL_FAST)" \
	  SYN_UNIT_NETLISTS="$(SYN_UNIT_NETLISTS)" \
	  $(STA) -no_init -no_splash -exit syn/timing.tcl > $(SYN_OUT)/sta.log 2>&1 \
	  || { tail -20 $(SYN_OUT)/sta.log; exit 1; }
	@tail -1 $(SYN_OUT)/sta.log
	@$(PASS)

# -----------------------------------------------------------------------------
# Macro path of the RAM wrapper
# -----------------------------------------------------------------------------
# Simulates the wrapper as synthesis builds it, with the macro models, against
# the flop model, with write masks and same-row reads, and with the wrapper's
# checker bound.
RAM_MACRO_SOURCES := rtl/common/sst_ram_1r1w_model.sv \
                     rtl/common/sst_ram_1r1w.sv \
                     rtl/common/sst_ram_1r1w_checker.sv \
                     $(wildcard rtl/common/sst_ram_macro_*.sv) \
                     syn/tb_ram_macros.sv

sim-ram-macros:
	@mkdir -p $(BUILD)/sim-ram-macros
	$(VERILATOR) $(SIM_FLAGS) +define+SYNTHESIS --Mdir $(BUILD)/sim-ram-macros \
	  --top-module tb_ram_macros -o sim $(RAM_MACRO_SOURCES) \
	  > $(BUILD)/sim-ram-macros/build.log 2>&1 \
	  || (tail -40 $(BUILD)/sim-ram-macros/build.log; echo BUILD FAILED; exit 1)
	$(BUILD)/sim-ram-macros/sim $(RUN_FLAGS) > $(BUILD)/sim-ram-macros/run.log 2>&1; \
	  status=$$?; tail -20 $(BUILD)/sim-ram-macros/run.log; \
	  test $$status -eq 0 && grep -q "RESULT: PASS" $(BUILD)/sim-ram-macros/run.log
	@$(PASS)
