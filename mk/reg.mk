# Register unit: APB decode, global registers, configuration ports, statistics; register header
REG_BUILD := $(BUILD)/reg

UNIT_TESTS += test-reg
LINT_TOPS += cw_reg:rtl/reg/reg.f cw_reg:rtl/reg/reg.f:UNITS_PRESENT=16\'h0ffe
LINT_TOPS += cw_stat:rtl/reg/reg.f cw_stat:rtl/reg/reg.f:ONU_COUNT=16 cw_stat:rtl/reg/reg.f:ONU_COUNT=256

.PHONY: test-reg test-reg-header test-stat test-dsq-shadow

test-reg: test-reg-header test-stat test-dsq-shadow
	@mkdir -p $(REG_BUILD)
	cd $(REG_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_reg.f --top tb_reg --seed 1 > sim.log 2>&1; status=$$?; tail -1 sim.log; exit $$status
	cd $(REG_BUILD) && $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,7,cw_reg) -F $(CW_ROOT)/dv/reg/tb_reg.f --top tb_reg --seed 2 > sim_random.log 2>&1; status=$$?; tail -1 sim_random.log; exit $$status
	cd $(REG_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_reg.f --top tb_reg_all --seed 1 > sim_all.log 2>&1; status=$$?; tail -1 sim_all.log; exit $$status

# statistics unit: default ONU count, 16 ONUs, and a random start state
test-stat:
	@mkdir -p $(REG_BUILD)/stat
	cd $(REG_BUILD)/stat && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_stat.f --top tb_stat --seed 1 > sim.log 2>&1; status=$$?; tail -1 sim.log; exit $$status
	cd $(REG_BUILD)/stat && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_stat.f --top tb_stat_16 --seed 3 > sim_16.log 2>&1; status=$$?; tail -1 sim_16.log; exit $$status
	cd $(REG_BUILD)/stat && $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,5,cw_stat) -F $(CW_ROOT)/dv/reg/tb_stat.f --top tb_stat --seed 2 > sim_random.log 2>&1; status=$$?; tail -1 sim_random.log; exit $$status

# the queue manager's table banks, commit against frame sync
test-dsq-shadow:
	@mkdir -p $(REG_BUILD)/dsq_shadow
	cd $(REG_BUILD)/dsq_shadow && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/reg/tb_dsq_shadow.f --top tb_dsq_shadow --seed 1 > sim.log 2>&1; status=$$?; tail -1 sim.log; exit $$status

# the register header must compile as plain C99 without warnings
test-reg-header:
	@mkdir -p $(REG_BUILD)
	cc -std=c99 -Wall -Wextra -Werror -pedantic -I$(CW_ROOT)/sw -c $(CW_ROOT)/dv/reg/regs_header_test.c -o $(REG_BUILD)/regs_header_test.o
