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

# Unit and top-level testbenches are verilated without --build, and their C++
# is compiled by a sub-make. Under make -j a unit's sub-make shares this make's
# job slots and JOBS is not used. A top-level build always runs TOP_JOBS jobs,
# because in a shared pool it would get one slot and end minutes after the rest.
TOP_JOBS       ?= $(JOBS)
VERILATE_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique --output-groups 0

# The evaluation code is compiled at the level given, the initialisation code
# at -O0.
# Verilator inlines a testbench's tasks into its initial block, and gcc takes
# minutes on such a coroutine at -O1 (12 MB in the top level, 4 MB in the
# walker bench), so a file over 3 MB that holds a coroutine is compiled at -O0.
# gcc refuses a precompiled header built at another level and then reads the
# header named on its command line, so that header is written too. The body
# is one group, so that a caller's && stops it when Verilator fails.
# With SIM_TIDY=1, which CI sets, a build's C++ and objects are deleted once
# it is linked, because CI never rebuilds and they would take 4 GB.
# A bench compiled at -O0 throughout gets an unused define on its slow half.
# Its fast and slow precompiled headers would otherwise share one ccache key,
# and a mutant copy, handed the header stored last for both, missed the
# cache on most of its objects (71 of 86 in unit-regs).
sim_make        = { for header in $(1)/*__pch.h; do for kind in fast slow; do test -f $$header.$$kind \
                  || echo "\#include \"$$(basename $$header)\"" > $$header.$$kind; done; done; \
                  $(MAKE) --no-print-directory -C $(1) -f V$(2).mk \
                  $(or $(4),$(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))) \
                  OPT_SLOW='-O0 $(if $(filter -O0,$(3)),-DSST_SLOW_HALF)' OPT_GLOBAL=-O1 \
                  'OPT_FAST=$$(if $$(filter $$(SIM_O0_OBJS),$$@),-O0,$(3))' \
                  SIM_O0_OBJS="$$(cd $(1) && grep -l '^VlCoroutine' $$(find . -maxdepth 1 -name '*.cpp' -size +3M) /dev/null \
                  | sed 's,^./,,; s,cpp$$,o,')" sim \
                  $(if $(SIM_TIDY),&& find $(1) -maxdepth 1 \( -name '*.cpp' -o -name '*.o' -o -name '*.a' -o -name '*.gch' \) -delete); }

# Coverage builds, which make ci asks for through the environment. Line and
# branch points are placed in the shipped RTL only, and the bound cover modules
# of dv/cover join every build that holds their unit. Each run writes its own
# data file for make coverage.
# Every unit bench is instrumented, and of the top-level builds only default,
# which holds every unit at full size and runs half of the top-level tests.
# Instrumenting the default build took 2,337 CPU s to build against 1,735
# plain, and its runs took no measurable extra time, so the other two
# builds stay plain to keep CI inside its CPU budget. Code that only their
# parameters reach must be hit by a unit bench or excluded with its reason.
COVERAGE         ?=
COVER_TOP_BUILDS := default
COVER_F          := dv/cover/cover.f
COVER_DIR         = $(BUILD)/coverage
COVER_FLAGS      := --coverage-line --coverage-user dv/cover/coverage.vlt
COVER_SV         := $(shell cat $(COVER_F) 2> /dev/null)
covered           = $(and $(COVERAGE),$(filter $(1),$(COVER_TOP_BUILDS) $(COVER_UNIT_CHECKS)))
cover_build       = $(if $(call covered,$(1)),$(COVER_FLAGS) $(2))
cover_run         = $(if $(call covered,$(2)),+verilator+coverage+file+$(COVER_DIR)/$(1).dat)
unit_covers       = $(foreach file,$(COVER_SV),$(if $(filter %/$(subst _cover.sv,.sv,$(notdir $(file))),$(shell cat dv/unit/$(1)/tb.f)),$(file)))

# C++ object cache, shared by every build below BUILD and by the mutant
# copies, whose objects differ from the product's in a few files only
OBJCACHE          ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR    ?= $(CURDIR)
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_SLOPPINESS

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Every build is linted and elaborated; the top-level tests name the builds
# they run on. odd holds core, slice and walker counts that are not powers of
# two, the three slices among them. Two slices are left to the crossbar, ring
# and register unit benches, because a top-level build of its own compiles
# the whole block again.
BUILDS               := default small odd
BUILD_PARAMS_default := N_CORES=16 N_SLICES=4 N_WALKERS=8
BUILD_PARAMS_small   := N_CORES=4  N_SLICES=1 N_WALKERS=2
BUILD_PARAMS_odd     := N_CORES=10 N_SLICES=3 N_WALKERS=5

verilator_params = $(addprefix -G,$(BUILD_PARAMS_$(1)))
slang_params     = $(addprefix -G ,$(BUILD_PARAMS_$(1)))

UNITS       := common l1 l1_12 xbar l2 l2_core l2_bank walker axi ref ring epoch walk_cache regs
UNIT_CHECKS := $(addprefix unit-,$(UNITS))

# The slice core and 4 KiB bank checks at their layout sizes are left plain,
# so coverage does not count them. unit-l1_12, at the 12 entries of the L1
# layout, is instrumented like the other unit tests.
UNCOVERED_UNITS   := l2_core l2_bank
COVER_UNIT_CHECKS := $(addprefix unit-,$(filter-out $(UNCOVERED_UNITS),$(UNITS)))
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
# A bench whose run takes seconds at -O0 is compiled at -O0, because -O1 adds
# more compile time than it takes off the run (walk cache bench: 99 s of C++
# and a 29 s run at -O0, 272 s and 2 s at -O1).
UNIT_OPT_xbar       := -O0
UNIT_OPT_epoch      := -O0
UNIT_OPT_regs       := -O0
UNIT_OPT_walk_cache := -O0
UNIT_OPT_ring       := -O0
UNIT_OPT_l1_12      := -O0
# The reduced L2 checks are compiled at -Og, which costs no more C++ time
# than -O0 here (66 s) and runs the bench's 220,000 cycles in 4 s, not 50 s.
UNIT_OPT_l2_core    := -Og
UNIT_OPT_l2_bank    := -Og

# A check may build the bench of another unit with other parameters. unit-l1_12
# runs the L1 bench at the entry count and slice count of the L1 layout, and
# unit-l2_core the L2 bench at the sizes of the slice core's layout.
# unit-l2_bank gives the slice the 4 KiB bank's 4 context-table entries. The
# table must hold more entries than the MSHRs and the compare stage can pin,
# and with 3 MSHRs the slice checker finds no victim, so it runs 2 MSHRs.
UNIT_BENCH_l1_12    := l1
UNIT_PARAMS_l1_12   := -GN_ENTRIES=12 -GN_SLICES=1
UNIT_BENCH_l2_core  := l2
UNIT_PARAMS_l2_core := -GCONTEXTS=8 -GMSHRS=4 -GISSUERS=4
UNIT_BENCH_l2_bank  := l2
UNIT_PARAMS_l2_bank := -GCONTEXTS=4 -GMSHRS=2 -GISSUERS=4
unit_bench         = $(or $(UNIT_BENCH_$(1)),$(1))

unit-%:
	@mkdir -p $(BUILD)/unit-$*
	@mkdir -p $(COVER_DIR) && rm -f $(COVER_DIR)/$@.dat
	+{ $(VERILATOR) $(VERILATE_FLAGS) --Mdir $(BUILD)/unit-$* -f dv/unit/$(call unit_bench,$*)/tb.f \
	  $(UNIT_PARAMS_$*) $(call cover_build,unit-$*,$(call unit_covers,$(call unit_bench,$*))) \
	  --top-module tb_$(call unit_bench,$*) -o sim \
	  && $(call sim_make,$(BUILD)/unit-$*,tb_$(call unit_bench,$*),$(or $(UNIT_OPT_$*),-O1)); } \
	  > $(BUILD)/unit-$*/build.log 2>&1 || (tail -40 $(BUILD)/unit-$*/build.log; echo BUILD FAILED; exit 1)
	$(BUILD)/unit-$*/sim $(RUN_FLAGS) $(call cover_run,$@,$@) > $(BUILD)/unit-$*/run.log 2>&1; \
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
-include syn/netlist.mk
-include dv/spike.mk
-include dv/formal/formal.mk
-include syn/pnr.mk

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
	+bash scripts/mutants_run.sh $* $(abspath $(BUILD))/mutants-$*
	@$(PASS)

# One row, so that CI runs the rows side by side. A row waits for its test to
# pass on the product, whose objects its own build then finds in the cache.
# Under make ci the copies are coverage builds like the product, because a
# plain copy would find none of the product's objects and compile its whole
# bench again. Their data files stay in the copy and are never merged.
MUTANT_TESTS := $(shell awk -F'\t' '!/^\#/ { print "mutant-" $$1 ":" $$8 }' dv/mutants/table.tsv)
$(foreach row,$(MUTANT_TESTS),$(eval $(row)))

mutant-%:
	+bash scripts/mutants_run.sh - $(abspath $(BUILD))/mutant-$* $*
	@$(PASS)

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
CI_CHECKS := $(LINT_CHECKS) $(ELAB_CHECKS) $(UNIT_CHECKS) $(TOP_CHECKS) $(FORMAL_CHECKS) $(SPIKE_CHECKS) \
             $(MUTANT_CHECKS) coverage

# CI runs each top-level build and each unit test as one goal, whose recipe
# goes on to the checks that wait for it, the longest first. Make starts a goal
# whose prerequisite has just finished only on its next pass over the goal
# list, and that pass stops at every goal it can start until a job slot is
# free, so as goals of their own the top-level runs waited ten minutes behind
# mutant rows. The top-level builds start first, so that the run ends with
# short checks filling the free job slots.
mutants_after = $(filter $(MUTANT_CHECKS),$(patsubst %:$(1),%,$(filter %:$(1),$(MUTANT_TESTS))))
CI_UNITS     := l2 walker walk_cache regs epoch xbar $(filter-out l2 walker walk_cache regs epoch xbar,$(UNITS))
CI_FIRST     := $(addprefix ci-top-,default odd small) elab-default lint-verilator-default elab-odd \
                lint-verilator-odd $(addprefix ci-unit-,$(CI_UNITS))
CI_GROUPED   := $(TOP_RUNS) $(UNIT_CHECKS) $(foreach unit,$(UNITS),$(call mutants_after,unit-$(unit))) $(SPIKE_CHECKS)

# the Spike replay runs on the small build and starts once it is linked
CI_AFTER_small := $(SPIKE_CHECKS)
CI_ORDER     := $(CI_FIRST) $(filter-out $(CI_FIRST) $(CI_GROUPED),$(CI_CHECKS))

# a sub-make without goals would run the default goal
ci-top-%:
	+$(MAKE) --no-print-directory $(BUILD)/top-$*/sim
	$(if $(call top_runs_of,$*)$(CI_AFTER_$*),+$(MAKE) --no-print-directory -k -o $(BUILD)/top-$*/sim $(call top_runs_of,$*) $(CI_AFTER_$*))

ci-unit-%:
	+$(MAKE) --no-print-directory unit-$*
	$(if $(call mutants_after,unit-$*),+$(MAKE) --no-print-directory -k -o unit-$* $(call mutants_after,unit-$*))

print-checks:
	@echo $(CI_CHECKS)

# CPU time per check
# Under CPU_TIMES every recipe line runs under GNU time, which appends wall,
# user and system seconds to $(BUILD)/cpu/<target>. Make splits SHELL at blanks
# and ignores quotes, so the format must hold no blank. A ci-<goal> line only
# starts sub-makes that time their own checks, so it is not timed itself.
CPU_DIR  = $(BUILD)/cpu
CPU_TIME ?= /usr/bin/time
ifdef CPU_TIMES
ifeq ($(wildcard $(CPU_TIME)),)
$(error CPU_TIMES needs GNU time as $(CPU_TIME) (Debian package time))
endif
$(shell mkdir -p $(CPU_DIR))
%: SHELL = $(CPU_TIME) -a -o $(CPU_DIR)/$(subst /,-,$(patsubst $(BUILD)/%,%,$@)) -f %e,%U,%S /bin/sh
ci-%: SHELL = /bin/sh
endif

# Coverage follows every other check, with or without failures.
ci:
	@rm -rf $(CPU_DIR)
	-COVERAGE=1 $(MAKE) -k CPU_TIMES=1 $(filter-out coverage,$(CI_ORDER))
	-COVERAGE=1 $(MAKE) CPU_TIMES=1 coverage

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Every unit test and instrumented top-level run must have left its data file,
# except a known failure, which may stop before writing it.
KNOWN_FAILURES := $(shell awk '!/^\#/ { print $$1 }' dv/tests/known_failures.txt 2> /dev/null)
COVER_RUNS     := $(COVER_UNIT_CHECKS) $(filter $(foreach build,$(COVER_TOP_BUILDS),top-$(build)-%),$(TOP_RUNS))
COVER_DATA     := $(addprefix $(COVER_DIR)/,$(addsuffix .dat,$(filter-out $(KNOWN_FAILURES),$(COVER_RUNS))))

.PHONY: coverage
coverage:
	@mkdir -p $(COVER_DIR) && rm -rf $(COVER_DIR)/annotate
	python3 scripts/coverage_check.py $(COVER_DIR) dv/cover/exclusions.txt $(COVER_DATA)
	@$(PASS)
