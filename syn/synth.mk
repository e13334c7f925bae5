# =============================================================================
# synth.mk : synthesis and static timing at the ASAP7 slow corner
# =============================================================================

STA          ?= sta
ASAP7_LIBS   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner, RVT
WC_LIB_NAMES := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                asap7sc7p5t_SEQ_RVT_SS_nldm_220123

L1_SOURCES   := rtl/pkg/sst_pkg.sv \
                rtl/common/sst_rr_arbiter.sv \
                rtl/l1/sst_l1_array.sv \
                rtl/l1/sst_l1_miss_queue.sv \
                rtl/l1/sst_l1_tlb.sv

.PHONY: timing-l1

# -----------------------------------------------------------------------------
# L1 TLB timing
# -----------------------------------------------------------------------------
# Timed before placement with ideal clocks and no wire load. Reset paths are
# left out, because the reset net is not yet buffered.
timing-l1: TIMING_OUT = $(abspath $(BUILD))/timing-l1
timing-l1:
	@test -d "$(ASAP7_LIBS)" || { echo "ASAP7 libraries not found, set FLOW_HOME"; exit 1; }
	@rm -rf $(TIMING_OUT) && mkdir -p $(TIMING_OUT)/lib
	@for lib in $(WC_LIB_NAMES); do \
	  if [ -f $(ASAP7_LIBS)/$$lib.lib.gz ]; then gzip -dc $(ASAP7_LIBS)/$$lib.lib.gz; \
	  else cat $(ASAP7_LIBS)/$$lib.lib; fi > $(TIMING_OUT)/lib/$$lib.lib || exit 1; \
	done
	SYN_TOP=sst_l1_tlb SYN_OUT=$(TIMING_OUT) SYN_PERIOD=2500 SYN_SOURCES="$(L1_SOURCES)" \
	  SYN_LIBS="$(addprefix $(TIMING_OUT)/lib/,$(addsuffix .lib,$(WC_LIB_NAMES)))" \
	  SYN_SEQ_LIB=$(TIMING_OUT)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  FLOW_HOME=$(FLOW_HOME) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(TIMING_OUT)/yosys.log -c syn/synth.tcl
	SYN_TOP=sst_l1_tlb SYN_OUT=$(TIMING_OUT) SYN_SDC=syn/sst.sdc \
	  SYN_LIBS="$(addprefix $(TIMING_OUT)/lib/,$(addsuffix .lib,$(WC_LIB_NAMES)))" \
	  $(STA) -no_init -no_splash -exit syn/timing.tcl > $(TIMING_OUT)/sta.log 2>&1 \
	  || { tail -20 $(TIMING_OUT)/sta.log; exit 1; }
	@tail -1 $(TIMING_OUT)/sta.log
	@$(PASS)
