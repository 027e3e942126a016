# Register unit: APB decode, global registers, configuration ports; register header
REG_BUILD := $(BUILD)/reg

UNIT_TESTS += test-reg
LINT_TOPS += cw_reg:rtl/reg/reg.f cw_reg:rtl/reg/reg.f:UNITS_PRESENT=16\'h0ffe

.PHONY: test-reg test-reg-header

test-reg: test-reg-header
	@mkdir -p $(REG_BUILD)
	cd $(REG_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_reg.f --top tb_reg --seed 1 > sim.log 2>&1; status=$$?; tail -1 sim.log; exit $$status
	cd $(REG_BUILD) && $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,7,cw_reg) -F $(CW_ROOT)/dv/reg/tb_reg.f --top tb_reg --seed 2 > sim_random.log 2>&1; status=$$?; tail -1 sim_random.log; exit $$status
	cd $(REG_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_reg.f --top tb_reg_all --seed 1 > sim_all.log 2>&1; status=$$?; tail -1 sim_all.log; exit $$status

# the register header must compile as plain C99 without warnings
test-reg-header:
	@mkdir -p $(REG_BUILD)
	cc -std=c99 -Wall -Wextra -Werror -pedantic -I$(CW_ROOT)/sw -c $(CW_ROOT)/dv/reg/regs_header_test.c -o $(REG_BUILD)/regs_header_test.o
