# Ranging and activation: lint tops and own testbench

RNG_BUILD := $(BUILD)/rng
RNG_RUNS ?= 16:1 128:2 256:3 128:4

UNIT_TESTS += test-rng
LINT_TOPS += cw_rng:rtl/rng/rng.f cw_rng:rtl/rng/rng.f:ONU_COUNT=16 cw_rng:rtl/rng/rng.f:ONU_COUNT=256

.PHONY: test-rng target-rng

# one run per ONU count and seed; even seeds start the design from a random state
test-rng:
	@mkdir -p $(RNG_BUILD)
	@for run in $(RNG_RUNS); do \
	  onus=$${run%%:*}; seed=$${run##*:}; \
	  if [ $$((seed % 2)) -eq 0 ]; then init="$(call SIM_RANDOM_INIT,$$seed,cw_rng)"; else init=""; fi; \
	  (cd $(RNG_BUILD) && $(SIM) $(SIM_FLAGS) $$init -F $(CW_ROOT)/dv/rng/tb_rng.f --top tb_rng \
	    -GONU_COUNT=$$onus --seed $$seed +seed=$$seed > test_$${onus}_$$seed.log 2>&1); status=$$?; \
	  echo "ONUs $$onus seed $$seed: $$(tail -1 $(RNG_BUILD)/test_$${onus}_$$seed.log)"; \
	  if [ $$status -ne 0 ] || ! grep -q "^[0-9]* passed, 0 failed" $(RNG_BUILD)/test_$${onus}_$$seed.log; then exit 1; fi; \
	done

# twenty seeds at the default size
target-rng:
	@$(MAKE) --no-print-directory test-rng RNG_RUNS="$$(for s in $$(seq 1 20); do printf '128:%s ' $$s; done)"

# the same testbench under Verilator, which later measures coverage
.PHONY: verilate-rng
verilate-rng:
	@mkdir -p $(RNG_BUILD)/verilator
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -F dv/rng/tb_rng.f --top-module tb_rng \
	  -GONU_COUNT=16 -Mdir $(RNG_BUILD)/verilator -o tb_rng > $(RNG_BUILD)/verilator/build.log 2>&1
	$(RNG_BUILD)/verilator/tb_rng +seed=1 > $(RNG_BUILD)/verilator/test.log 2>&1; \
	  status=$$?; tail -1 $(RNG_BUILD)/verilator/test.log; \
	  grep -q "^[0-9]* passed, 0 failed" $(RNG_BUILD)/verilator/test.log && exit $$status || exit 1
