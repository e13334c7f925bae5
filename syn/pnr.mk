# =============================================================================
# pnr.mk : unit layouts on the stock OpenROAD flow
# =============================================================================

PNR_BUILD ?= $(abspath $(BUILD))/pnr
PNR_CORES ?= $(shell nproc)

# Units whose layout peaks under 6 GB run together, the rest one at a time,
# because their detailed routing takes 7 to 22 GB.
PNR_SMALL_UNITS := regs ring fence axi
PNR_LARGE_UNITS := bank2m l1 xbar pool slice bank
PNR_UNITS       := $(PNR_SMALL_UNITS) $(PNR_LARGE_UNITS)

PNR_CHECKS := $(addprefix pnr-,$(PNR_UNITS))

.PHONY: pnr pnr-small pnr-table $(PNR_CHECKS) $(addprefix pnr-ports-,$(PNR_UNITS))

# -----------------------------------------------------------------------------
# Every unit
# -----------------------------------------------------------------------------
# Every unit is run even after one fails, and a unit passes only when its
# sign-off passed in this run.
pnr:
	@rm -f $(addprefix $(BUILD)/pass/,$(PNR_CHECKS) pnr)
	-@$(MAKE) --no-print-directory -k -j$(words $(PNR_SMALL_UNITS)) pnr-small
	-@for unit in $(PNR_LARGE_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit; \
	done
	@$(MAKE) --no-print-directory pnr-table
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  test -f $(BUILD)/pass/pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "layout failed:$$failed"; exit 1; fi
	@$(PASS)

pnr-small: $(addprefix pnr-,$(PNR_SMALL_UNITS))

pnr-table:
	@for unit in $(PNR_UNITS); do \
	  summary=$(PNR_BUILD)/$$unit/reports/asap7/$$unit/base/signoff.txt; \
	  echo "-------------------------------------------------------------------------------"; \
	  if [ -f $$summary ]; then cat $$summary; \
	  elif [ -d $(PNR_BUILD)/$$unit ]; then echo "$$unit: no result, the flow stopped or is still running (see $(PNR_BUILD)/$$unit/logs)"; \
	  else echo "$$unit: not run"; fi; \
	done

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
# The flow runs in its own folder under PNR_BUILD with the unit's config, and
# signoff.tcl then reads the routed result. MAKEFLAGS is cleared, so this
# project's command-line variables never reach the flow.
pnr_flow = $(MAKE) --no-print-directory -C $(PNR_BUILD)/$(1) -f $(FLOW_HOME)/Makefile MAKEFLAGS= \
           DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(1)/config.mk WORK_HOME=$(PNR_BUILD)/$(1) \
           NUM_CORES=$(PNR_CORES)

# The flow rebuilds a step only when the RTL is newer than its result, so a
# unit's folder is cleared when its RTL, constraints, settings or step hooks
# (a unit may use another unit's) differ from those of its last run.
pnr_inputs = $(addprefix $(CURDIR)/,$(shell cat $(RTL_F)) syn/sst.sdc syn/pnr/unit.sdc \
             syn/pnr/common.mk syn/pnr/repair_limit.tcl \
             $(sort $(wildcard syn/pnr/$(1)/* syn/pnr/*/*.tcl)))

$(PNR_CHECKS): pnr-%:
	@test -f syn/pnr/$*/config.mk || { echo "unknown layout unit $*"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "OpenROAD flow not found, set FLOW_HOME"; exit 1; }
	@inputs=$$(cat $(call pnr_inputs,$*) | md5sum | cut -d' ' -f1); \
	if [ -d $(PNR_BUILD)/$* ] && [ "$$(cat $(PNR_BUILD)/$*/inputs.md5 2>/dev/null)" != "$$inputs" ]; then \
	  echo "inputs of $* changed since its last run, starting afresh"; rm -rf $(PNR_BUILD)/$*; \
	fi; \
	mkdir -p $(PNR_BUILD)/$* && echo $$inputs > $(PNR_BUILD)/$*/inputs.md5
	$(call pnr_flow,$*) > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || { grep -v 'STA-1111' $(PNR_BUILD)/$*/flow.log | tail -30; echo "layout of $* stopped"; exit 1; }
	rm -f $(PNR_BUILD)/$*/reports/asap7/$*/base/signoff.txt
	$(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  > $(PNR_BUILD)/$*/signoff.log 2>&1; \
	  if grep -q '^unit ' $(PNR_BUILD)/$*/signoff.log; then sed -n '/^unit /,$$p' $(PNR_BUILD)/$*/signoff.log; \
	  else tail -20 $(PNR_BUILD)/$*/signoff.log; fi; \
	  grep -q '^SIGNOFF PASSED' $(PNR_BUILD)/$*/signoff.log
	@$(PASS)

# -----------------------------------------------------------------------------
# Port slack of a routed unit
# -----------------------------------------------------------------------------
# Re-times a finished layout against the present SDC on the ports that match
# SLACK_PORTS, so that a port share moved between two units can be checked on
# the routed side that gives up time, without a new run.
$(addprefix pnr-ports-,$(PNR_UNITS)): pnr-ports-%:
	@test -n "$(SLACK_PORTS)" || { echo "set SLACK_PORTS to a port pattern"; exit 1; }
	$(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr/port_slack.tcl RUN_LOG_NAME_STEM=port_slack \
	  SLACK_PORTS='$(SLACK_PORTS)' > $(PNR_BUILD)/$*/port_slack.log 2>&1; \
	  sed -n '/^corner /,$$p' $(PNR_BUILD)/$*/port_slack.log; \
	  grep -q '^PORT SLACK PASSED' $(PNR_BUILD)/$*/port_slack.log
	@$(PASS)
