# =============================================================================
# Makefile : lint, elaboration and tests of Seedsnipe-TLB
# =============================================================================

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
BUILD       ?= build
SEED        ?= 1
JOBS        ?= 4

RTL_F       := rtl/sst.f
SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --build-jobs $(JOBS) \
               -CFLAGS -O1
RUN_FLAGS   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNITS       := common l1 xbar l2 walker axi

.PHONY: all lint elab test unit-tests top-tests $(addprefix unit-,$(UNITS))

all: lint elab test

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------
# Each testbench prints "RESULT: PASS <name>" as its last act and exits 0.
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(SIM_FLAGS) --Mdir $(BUILD)/unit-$* -f dv/unit/$*/tb.f --top-module tb_$* -o sim \
	  > $(BUILD)/unit-$*/build.log 2>&1 || (tail -40 $(BUILD)/unit-$*/build.log; exit 1)
	$(BUILD)/unit-$*/sim $(RUN_FLAGS) > $(BUILD)/unit-$*/run.log 2>&1; \
	  status=$$?; tail -20 $(BUILD)/unit-$*/run.log; \
	  test $$status -eq 0 && grep -q "RESULT: PASS" $(BUILD)/unit-$*/run.log
