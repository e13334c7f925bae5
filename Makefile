# =============================================================================
# Makefile : lint, elaboration, tests and models of Seedsnipe-TLB
# =============================================================================

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
BUILD       ?= build
SEED        ?= 1
JOBS        ?= 4

RTL_F       := rtl/sst.f
CHECKERS_F  := rtl/sst_checkers.f
WAIVERS     := rtl/lint_waivers.vlt

SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --build-jobs $(JOBS) \
               -CFLAGS -O1
RUN_FLAGS   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Every build is linted and elaborated; the top-level tests name the builds
# they run on. odd covers two slices and core and walker counts that are not
# powers of two.
BUILDS              := default small slices3 odd
BUILD_PARAMS_default := N_CORES=16 N_SLICES=4 N_WALKERS=8
BUILD_PARAMS_small   := N_CORES=4 N_SLICES=1 N_WALKERS=2
BUILD_PARAMS_slices3 := N_CORES=16 N_SLICES=3 N_WALKERS=8
BUILD_PARAMS_odd     := N_CORES=10 N_SLICES=2 N_WALKERS=5

verilator_params = $(addprefix -G,$(BUILD_PARAMS_$(1)))
slang_params     = $(addprefix -G ,$(BUILD_PARAMS_$(1)))

UNITS       := common l1 xbar l2 walker axi ref ring epoch walk_cache regs
UNIT_CHECKS := $(addprefix unit-,$(UNITS))
LINT_CHECKS := $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))
ELAB_CHECKS := $(addprefix elab-,$(BUILDS))

.PHONY: all lint elab test ci mutants print-checks

all: lint elab test

# each check leaves $(BUILD)/pass/<check> when it passes
PASS = mkdir -p $(BUILD)/pass && touch $(BUILD)/pass/$@

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(LINT_CHECKS)

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) -f $(CHECKERS_F) --top-module sst_top \
	  $(call verilator_params,$*)
	@$(PASS)

lint-slang-%:
	$(SLANG) -q --error-limit=50 -Weverything -Werror -Wno-unused -Wno-implicit-conv \
	  -f $(RTL_F) -f $(CHECKERS_F) --top sst_top $(call slang_params,$*)
	@$(PASS)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# Yosys reads each whole build; check -assert fails on an undriven or
# multiply driven net or a combinational loop, and no latch may remain.
elab: $(ELAB_CHECKS)

elab-%:
	@mkdir -p $(BUILD)/elab-$*
	ELAB_PARAMS="$(call slang_params,$*)" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab-$*/yosys.log -c syn/elab.tcl
	@$(PASS)

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------
# Each testbench prints "RESULT: PASS <name>" as its last act and exits 0.
# The crossbar bench holds four full crossbars, whose C++ takes three times
# longer to compile at -O1 than its run takes at -O0.
UNIT_FLAGS_xbar := -CFLAGS -O0

unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(SIM_FLAGS) $(UNIT_FLAGS_$*) --Mdir $(BUILD)/unit-$* -f dv/unit/$*/tb.f --top-module tb_$* -o sim \
	  > $(BUILD)/unit-$*/build.log 2>&1 || (tail -40 $(BUILD)/unit-$*/build.log; echo BUILD FAILED; exit 1)
	$(BUILD)/unit-$*/sim $(RUN_FLAGS) > $(BUILD)/unit-$*/run.log 2>&1; \
	  status=$$?; tail -20 $(BUILD)/unit-$*/run.log; \
	  test $$status -eq 0 && grep -q "RESULT: PASS" $(BUILD)/unit-$*/run.log
	@$(PASS)

# -----------------------------------------------------------------------------
# Top-level tests and models
# -----------------------------------------------------------------------------
TOP_CHECKS :=
-include dv/tb/top_tests.mk
-include model/model.mk
-include syn/synth.mk

test: $(UNIT_CHECKS) $(TOP_CHECKS)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# The table holds deliberate test bugs. A unit's rows join CI once its own
# tests pass.
MUTANT_UNITS    := $(shell awk -F'\t' '!/^\#/ { print $$2 }' dv/mutants/table.tsv | sort -u)
MUTANT_UNITS_CI := l1 xbar l2 walker axi ring epoch walk_cache regs
MUTANT_ROWS_CI  := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS_CI) " \
                     '!/^\#/ && index(units, " " $$2 " ") { print $$1 }' dv/mutants/table.tsv)
MUTANT_CHECKS   := $(addprefix mutant-,$(MUTANT_ROWS_CI))

mutants: $(addprefix mutants-,$(MUTANT_UNITS))

mutants-%:
	bash scripts/mutants_run.sh $* $(abspath $(BUILD))/mutants-$*
	@$(PASS)

# one row, so that CI runs the rows side by side
mutant-%:
	bash scripts/mutants_run.sh - $(abspath $(BUILD))/mutant-$* $*
	@$(PASS)

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
CI_CHECKS := $(LINT_CHECKS) $(ELAB_CHECKS) $(UNIT_CHECKS) $(TOP_CHECKS) $(MUTANT_CHECKS)

print-checks:
	@echo $(CI_CHECKS)

ci:
	-$(MAKE) -k $(CI_CHECKS)
