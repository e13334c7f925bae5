# =============================================================================
# model.mk : Murphi model checks of the shootdown protocol
# =============================================================================

RUMUR        ?= rumur
MODEL_CC     ?= cc
MODEL_DIR    := $(BUILD)/model
MODEL_NAMES  := sst_ring_messages sst_slice_pipeline
MODEL_LIMIT  := 300

.PHONY: model

model: $(addprefix $(MODEL_DIR)/,$(MODEL_NAMES))
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  echo "model $$name"; \
	  timeout $(MODEL_LIMIT) $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; \
	  result=$$?; \
	  grep -v -e "thread [0-9]*:" $(MODEL_DIR)/$$name.log | tail -12; \
	  if [ $$result -eq 124 ]; then \
	    echo "model $$name: not finished within $(MODEL_LIMIT) s"; status=1; \
	  elif [ $$result -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$$name.log; then \
	    echo "model $$name: FAIL"; status=1; \
	  else \
	    echo "model $$name: PASS"; \
	  fi; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Checker build
# -----------------------------------------------------------------------------
$(MODEL_DIR)/%.c: model/%.m
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --pack-state off --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread
