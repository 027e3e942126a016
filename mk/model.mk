# Murphi models, run by make model outside CI

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_BUILD := $(BUILD)/model

MODEL_TARGETS += model-reassembly model-reassembly-bypass

.PHONY: model model-reassembly model-reassembly-bypass model-reassembly-wide model-tool

model:
	$(MAKE) --no-print-directory $(MODEL_TARGETS)

model-tool:
	@command -v $(RUMUR) > /dev/null || { echo "error: $(RUMUR) not found; install the Debian package rumur"; exit 1; }
	@command -v $(MODEL_CC) > /dev/null || { echo "error: C compiler $(MODEL_CC) not found"; exit 1; }

# the reassembly pipeline with its two write-back registers must pass
model-reassembly: model-tool
	mkdir -p $(MODEL_BUILD)
	$(RUMUR) --deadlock-detection stuck --pack-state off --output $(MODEL_BUILD)/reassembly.c model/reassembly.m
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/reassembly $(MODEL_BUILD)/reassembly.c -lpthread
	$(MODEL_BUILD)/reassembly > $(MODEL_BUILD)/reassembly.log 2>&1; status=$$?; \
	  grep -A4 '^Status' $(MODEL_BUILD)/reassembly.log; \
	  test $$status -eq 0 && grep -q 'No error found' $(MODEL_BUILD)/reassembly.log

# with one write-back register the model must find the stale read
model-reassembly-bypass: model-tool
	mkdir -p $(MODEL_BUILD)
	sed 's/^  BYPASS: 2;/  BYPASS: 1;/' model/reassembly.m > $(MODEL_BUILD)/reassembly_bypass1.m
	grep -q '^  BYPASS: 1;' $(MODEL_BUILD)/reassembly_bypass1.m
	$(RUMUR) --deadlock-detection stuck --pack-state off --output $(MODEL_BUILD)/reassembly_bypass1.c $(MODEL_BUILD)/reassembly_bypass1.m
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/reassembly_bypass1 $(MODEL_BUILD)/reassembly_bypass1.c -lpthread
	! $(MODEL_BUILD)/reassembly_bypass1 > $(MODEL_BUILD)/reassembly_bypass1.log 2>&1
	grep -q 'invariant "cell ownership" failed' $(MODEL_BUILD)/reassembly_bypass1.log
	@echo "stale read found with one write-back register, as expected"

# three cells and no liveness property, about four minutes; not part of make model
model-reassembly-wide: model-tool
	mkdir -p $(MODEL_BUILD)
	sed -e 's/^  CELLS: 2;/  CELLS: 3;/' -e '/^liveness "drains"/,$$d' model/reassembly.m > $(MODEL_BUILD)/reassembly_wide.m
	grep -q '^  CELLS: 3;' $(MODEL_BUILD)/reassembly_wide.m
	$(RUMUR) --deadlock-detection stuck --pack-state off --output $(MODEL_BUILD)/reassembly_wide.c $(MODEL_BUILD)/reassembly_wide.m
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/reassembly_wide $(MODEL_BUILD)/reassembly_wide.c -lpthread
	$(MODEL_BUILD)/reassembly_wide > $(MODEL_BUILD)/reassembly_wide.log 2>&1; status=$$?; \
	  grep -A4 '^Status' $(MODEL_BUILD)/reassembly_wide.log; \
	  test $$status -eq 0 && grep -q 'No error found' $(MODEL_BUILD)/reassembly_wide.log
