# Upstream burst aligner: lint top and own testbench

USA_BUILD := $(BUILD)/usa
USA_SEEDS ?= 1 2 3 4

UNIT_TESTS += test-usa test-usa-rest
LINT_TOPS += cw_usa:rtl/usa/usa.f

.PHONY: test-usa test-usa-rest target-usa verilate-usa

# one run per seed; even seeds start the design from a random state
test-usa:
	@mkdir -p $(USA_BUILD)
	@for seed in $(USA_SEEDS); do \
	  if [ $$((seed % 2)) -eq 0 ]; then init="$(call SIM_RANDOM_INIT,$$seed,cw_usa)"; else init=""; fi; \
	  (cd $(USA_BUILD) && $(SIM) $(SIM_FLAGS) $$init -F $(CW_ROOT)/dv/usa/tb_usa.f --top tb_usa \
	    --seed $$seed +seed=$$seed > test_$$seed.log 2>&1); status=$$?; \
	  echo "seed $$seed: $$(tail -1 $(USA_BUILD)/test_$$seed.log)"; \
	  if [ $$status -ne 0 ] || ! grep -q "^[0-9]* passed, 0 failed" $(USA_BUILD)/test_$$seed.log; then exit 1; fi; \
	done

# bursts of 161 to 181 codewords closed right after the delimiter word
test-usa-rest:
	@mkdir -p $(USA_BUILD)
	@cd $(USA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/usa/tb_usa.f --top tb_usa \
	  --seed 1 +seed=1 +test=full_rest > rest.log 2>&1; status=$$?; \
	echo "full_rest: $$(tail -1 rest.log)"; \
	if [ $$status -ne 0 ] || ! grep -q "^[0-9]* passed, 0 failed" rest.log; then exit 1; fi

# forty seeds, about two minutes
target-usa:
	@$(MAKE) --no-print-directory test-usa USA_SEEDS="$$(seq -s ' ' 1 40)"

# the same testbench under Verilator, which later measures coverage
verilate-usa:
	@mkdir -p $(USA_BUILD)/verilator
	verilator --binary --timing --assert -Wno-fatal -F dv/usa/tb_usa.f --top-module tb_usa \
	  -Mdir $(USA_BUILD)/verilator -o tb_usa > $(USA_BUILD)/verilator/build.log 2>&1
	$(USA_BUILD)/verilator/tb_usa +seed=1 > $(USA_BUILD)/verilator/test.log 2>&1; \
	  status=$$?; tail -2 $(USA_BUILD)/verilator/test.log; exit $$status
