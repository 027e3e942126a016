# Upstream deframer: unit testbench, Verilator build and lint tops

USD_BUILD := $(BUILD)/usd
USD_SEEDS ?= 1 2
USD_TARGET_SEEDS ?= 3 4 5 6 7 8 9 10

UNIT_TESTS += test-usd test-usd-bad-header test-usd-age
LINT_TOPS += cw_usd:rtl/usd/usd.f
LINT_TOPS += cw_usd:rtl/usd/usd.f:USR_CELLS=1024
LINT_TOPS += cw_usd:rtl/usd/usd.f:ONU_COUNT=256,ALLOC_COUNT=2048
LINT_TOPS += cw_usd:rtl/usd/usd.f:ONU_COUNT=16,ALLOC_COUNT=128

.PHONY: test-usd test-usd-bad-header test-usd-age target-usd usd-verilator

define usd_run
	mkdir -p $(USD_BUILD)/seed$(1)$(3)
	cd $(USD_BUILD)/seed$(1)$(3) && $(SIM) $(SIM_FLAGS) $(2) -F $(CW_ROOT)/dv/usd/usd.f --top tb_usd --seed $(1) > run.log 2>&1; \
	  status=$$?; tail -n 1 run.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed$$' run.log || { grep -m 20 -E 'ERROR|FATAL|Error' run.log; exit 1; }

endef

# the last run starts the design from a random state
test-usd:
	$(foreach seed,$(USD_SEEDS),$(call usd_run,$(seed)))
	$(call usd_run,3,$(call SIM_RANDOM_INIT,3,cw_usd),_random_start)

# message slots of bursts whose header was bad or named another ONU
test-usd-bad-header:
	$(call usd_run,1,+test=bad_header_messages,_bad_header)

# frames open across AGE_LIMIT syncs for less than, and more than, the limit
test-usd-age:
	$(call usd_run,1,+test=age_limit,_age)

target-usd:
	$(foreach seed,$(USD_TARGET_SEEDS),$(call usd_run,$(seed)))

# the same testbench under Verilator, which later measures coverage
usd-verilator:
	mkdir -p $(USD_BUILD)/verilator
	verilator --binary --timing --assert -Wno-fatal -F $(CW_ROOT)/dv/usd/usd.f --top-module tb_usd \
	  -Mdir $(USD_BUILD)/verilator/obj -o tb_usd > $(USD_BUILD)/verilator/build.log 2>&1 || \
	  { tail -n 30 $(USD_BUILD)/verilator/build.log; exit 1; }
	cd $(USD_BUILD)/verilator && ./obj/tb_usd +seed=1 > run.log 2>&1; status=$$?; grep -E "passed, [0-9]+ failed$$" run.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed$$' run.log
