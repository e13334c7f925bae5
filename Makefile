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

# builds under lint: default and smallest
BUILD_DEFAULT := -GN_CORES=16 -GN_SLICES=4 -GN_WALKERS=8
BUILD_SMALL   := -GN_CORES=4 -GN_SLICES=1 -GN_WALKERS=2
SLANG_DEFAULT := -G N_CORES=16 -G N_SLICES=4 -G N_WALKERS=8
SLANG_SMALL   := -G N_CORES=4 -G N_SLICES=1 -G N_WALKERS=2

UNITS       := common l1 xbar l2 walker axi ref
UNIT_CHECKS := $(addprefix unit-,$(UNITS))
LINT_CHECKS := lint-verilator-default lint-verilator-small lint-slang-default lint-slang-small

.PHONY: all lint elab test ci mutants print-checks $(LINT_CHECKS)

all: lint elab test

# each check leaves $(BUILD)/pass/<check> when it passes
PASS = mkdir -p $(BUILD)/pass && touch $(BUILD)/pass/$@

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(LINT_CHECKS)

lint-verilator-default:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) -f $(CHECKERS_F) --top-module sst_top $(BUILD_DEFAULT)
	@$(PASS)

lint-verilator-small:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) -f $(CHECKERS_F) --top-module sst_top $(BUILD_SMALL)
	@$(PASS)

lint-slang-default:
	$(SLANG) -q --error-limit=50 -Weverything -Werror -Wno-unused -Wno-implicit-conv \
	  -f $(RTL_F) -f $(CHECKERS_F) --top sst_top $(SLANG_DEFAULT)
	@$(PASS)

lint-slang-small:
	$(SLANG) -q --error-limit=50 -Weverything -Werror -Wno-unused -Wno-implicit-conv \
	  -f $(RTL_F) -f $(CHECKERS_F) --top sst_top $(SLANG_SMALL)
	@$(PASS)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# Yosys reads the whole default build; check -assert fails on an undriven or
# multiply driven net or a combinational loop, and no latch may remain.
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@$(PASS)

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------
# Each testbench prints "RESULT: PASS <name>" as its last act and exits 0.
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(SIM_FLAGS) --Mdir $(BUILD)/unit-$* -f dv/unit/$*/tb.f --top-module tb_$* -o sim \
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
MUTANT_UNITS_CI := l1 xbar l2 walker axi
MUTANT_CHECKS   := $(addprefix mutants-,$(MUTANT_UNITS_CI))

mutants: $(addprefix mutants-,$(MUTANT_UNITS))

mutants-%:
	bash scripts/mutants_run.sh $* $(abspath $(BUILD))/mutants-$*
	@$(PASS)

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
CI_CHECKS := $(LINT_CHECKS) elab $(UNIT_CHECKS) $(TOP_CHECKS) $(MUTANT_CHECKS)

print-checks:
	@echo $(CI_CHECKS)

ci:
	-$(MAKE) -k $(CI_CHECKS)
