# shared RTL: its own lint tops and self-test
LINT_TOPS += cw_fifo:rtl/common/common.f cw_fifo_ram:rtl/common/common.f cw_hec_check:rtl/common/common.f cw_hec_gen:rtl/common/common.f cw_pipe:rtl/common/common.f cw_skid:rtl/common/common.f cw_rst_sync:rtl/common/common.f
UNIT_TESTS += test-common

.PHONY: test-common test-ram

test-common:
	@mkdir -p $(BUILD)/common
	$(PYTHON) dv/lib/hec_vectors.py $(BUILD)/common/hec.txt 3000 11
	cd $(BUILD)/common && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/lib/tb_common.f --top tb_common --seed 1 +hec=$(BUILD)/common/hec.txt > sim.log 2>&1; status=$$?; tail -3 sim.log; exit $$status

# RAM wrappers against plain arrays, through the macro models
UNIT_TESTS += test-ram

test-ram:
	@mkdir -p $(BUILD)/ram
	cd $(BUILD)/ram && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/ram/tb_ram.f --top tb_ram --seed 1 > sim.log 2>&1; status=$$?; tail -1 sim.log; exit $$status
