# Top-level tests: the environment's self-test, then end-to-end runs on cw_olt

TOP_BUILD := $(BUILD)/top
TOP_RTL := rtl/top/olt.f
TOP_SEED ?= 1
TOP_TESTS := smoke traffic backpressure delimiter missing minburst guard uncorrectable reset \
	threshold hold
TOP_DS_TARGETS := ds_random ds_rate
VERILATOR ?= verilator

UNIT_TESTS += test-top

.PHONY: test-top test-top-loop target-top-ds target-top-noise top-verilator

# Each run dumps its codewords; the parity check of the dump is part of the test.
define top_run
	@mkdir -p $(TOP_BUILD)
	@test -f $(TOP_RTL) || { echo "$(TOP_RTL) is missing: the top cannot be built"; exit 1; }
	@rm -f $(TOP_BUILD)/$(1)_cw.txt
	@echo "top test $(1), seed $(TOP_SEED)"
	@$(SIM) $(SIM_FLAGS) -F dv/top/tb.f -F $(TOP_RTL) --top tb_top --seed $(TOP_SEED) \
		$(call SIM_RANDOM_INIT,$(TOP_SEED),cw_olt) +TEST=$(1) +DUMP=$(TOP_BUILD)/$(1)_cw.txt \
		$(2) > $(TOP_BUILD)/$(1).log 2>&1; status=$$?; \
		grep -E "^(downstream|upstream|line):|passed, .* failed" $(TOP_BUILD)/$(1).log; \
		grep -qE "^[0-9]+ passed, 0 failed" $(TOP_BUILD)/$(1).log && test $$status -eq 0 || \
		{ grep -m 20 -E "ERROR|FATAL|error" $(TOP_BUILD)/$(1).log; exit 1; }
	@$(PYTHON) dv/top/check_codewords.py $(TOP_BUILD)/$(1)_cw.txt --min-ds 362
endef

test-top-loop:
	@mkdir -p $(TOP_BUILD)
	@rm -f $(TOP_BUILD)/loop_cw.txt
	@$(PYTHON) dv/lib/hec_vectors.py $(TOP_BUILD)/hec.txt 2000 5
	@$(SIM) $(SIM_FLAGS) -F dv/top/loop.f --top tb_loop --seed $(TOP_SEED) \
		+DUMP=$(TOP_BUILD)/loop_cw.txt +HEC=$(TOP_BUILD)/hec.txt > $(TOP_BUILD)/loop.log 2>&1; status=$$?; \
		tail -n 4 $(TOP_BUILD)/loop.log; test $$status -eq 0
	@$(PYTHON) dv/top/check_codewords.py $(TOP_BUILD)/loop_cw.txt --min-ds 1800 --min-us 10

test-top-%:
	$(call top_run,$*)

test-top: test-top-loop $(addprefix test-top-,$(TOP_TESTS))

# Downstream targets run longer and are kept out of the unit's test
target-top-ds:
	$(call top_run,ds_random,+WATCHDOG=3000000)
	$(call top_run,ds_rate,+WATCHDOG=3000000)

# Upstream at the code's design error rates, hard and soft
target-top-noise:
	$(call top_run,hard_noise)
	$(call top_run,soft_noise)

# The testbench must also build under Verilator, which measures coverage
top-verilator:
	@mkdir -p $(TOP_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-WIDTH --timescale 1ns/1ps \
		-Mdir $(TOP_BUILD)/verilator -F dv/top/tb.f -F $(TOP_RTL) --top-module tb_top
