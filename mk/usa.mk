# Upstream burst aligner: lint top and own testbench

USA_BUILD := $(BUILD)/usa
USA_SEED ?= 1

UNIT_TESTS += test-usa
LINT_TOPS += cw_usa:rtl/usa/usa.f

.PHONY: test-usa verilate-usa

test-usa:
	@mkdir -p $(USA_BUILD)
	@cd $(USA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/usa/tb_usa.f --top tb_usa \
	  --seed $(USA_SEED) +seed=$(USA_SEED) > test.log 2>&1; status=$$?; tail -3 test.log; \
	  grep -q "^[0-9]* passed, 0 failed" test.log && exit $$status || exit 1

# the same testbench under Verilator, which later measures coverage
verilate-usa:
	@mkdir -p $(USA_BUILD)/verilator
	verilator --binary --timing --assert -Wno-fatal -F dv/usa/tb_usa.f --top-module tb_usa \
	  -Mdir $(USA_BUILD)/verilator -o tb_usa > $(USA_BUILD)/verilator/build.log 2>&1
	$(USA_BUILD)/verilator/tb_usa +seed=$(USA_SEED) > $(USA_BUILD)/verilator/test.log 2>&1; \
	  status=$$?; tail -3 $(USA_BUILD)/verilator/test.log; exit $$status
