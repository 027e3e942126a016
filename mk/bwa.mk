# Bandwidth allocator
BWA_BUILD := $(BUILD)/bwa

UNIT_TESTS += test-bwa test-bwa-spacing test-bwa-room
LINT_TOPS += cw_bwa:rtl/bwa/bwa.f cw_bwa:rtl/bwa/bwa.f:ONU_COUNT=16,ALLOC_COUNT=128 cw_bwa:rtl/bwa/bwa.f:ONU_COUNT=256,ALLOC_COUNT=2048 cw_bwa:rtl/bwa/bwa.f:ALLOC_COUNT=128 cw_bwa:rtl/bwa/bwa.f:ONU_COUNT=256

.PHONY: test-bwa test-bwa-spacing test-bwa-room bwa-verilator

# random tables of all four classes against the model at 1,024 IDs, again
# from a random start state and at 128 IDs on 16 ONUs, then map build time
# at 2,048 IDs on 128 and 256 ONUs
test-bwa:
	@mkdir -p $(BWA_BUILD)
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa --seed 1 > sim.log 2>&1; status=$$?; grep "map build\|compared\|by class\|sub-windows" sim.log; tail -1 sim.log; exit $$status
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,7,cw_bwa) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa --seed 2 > sim_random.log 2>&1; status=$$?; tail -1 sim_random.log; exit $$status
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa_small --seed 1 > sim_small.log 2>&1; status=$$?; grep "map build\|compared" sim_small.log; tail -1 sim_small.log; exit $$status
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa_2048 --seed 1 > sim_2048.log 2>&1; status=$$?; grep "map build\|compared" sim_2048.log; tail -1 sim_2048.log; exit $$status
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa_256 --seed 1 > sim_256.log 2>&1; status=$$?; grep "map build\|compared" sim_256.log; tail -1 sim_256.log; exit $$status

# fixed tables whose burst counts divide one another, placed side by side
test-bwa-spacing:
	@mkdir -p $(BWA_BUILD)
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa --seed 1 +BWA_TEST=spacing > sim_spacing.log 2>&1; status=$$?; grep "compared" sim_spacing.log; tail -1 sim_spacing.log; exit $$status

# structure room kept by the commit check, and a software quiet window
# that gets no sub-window
test-bwa-room:
	@mkdir -p $(BWA_BUILD)
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa --seed 1 +BWA_TEST=room > sim_room.log 2>&1; status=$$?; grep "compared\|sub-windows" sim_room.log; tail -1 sim_room.log; exit $$status
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa --seed 1 +BWA_TEST=quiet > sim_quiet.log 2>&1; status=$$?; grep "compared\|sub-windows" sim_quiet.log; tail -1 sim_quiet.log; exit $$status

# the small testbench under Verilator, for line and branch coverage later
bwa-verilator:
	rm -rf $(BWA_BUILD)/verilator && mkdir -p $(BWA_BUILD)/verilator
	cd $(BWA_BUILD)/verilator && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top-module tb_bwa_small -Mdir obj -o tb_bwa_small \
	  > build.log 2>&1 || { tail -n 30 build.log; exit 1; }
	cd $(BWA_BUILD)/verilator && ./obj/tb_bwa_small > run.log 2>&1; status=$$?; \
	  grep -E '^[0-9]+ passed' run.log; \
	  test $$status -eq 0 && grep -qE '^[0-9]+ passed, 0 failed$$' run.log

# polls that find no room at the end of a nearly full frame, counted in
# DYNAMIC bits 31:16
UNIT_TESTS += test-bwa-no-room
.PHONY: test-bwa-no-room
test-bwa-no-room:
	@mkdir -p $(BWA_BUILD)
	cd $(BWA_BUILD) && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/bwa/tb_bwa.f --top tb_bwa_small --seed 1 +no_room > sim_no_room.log 2>&1; status=$$?; grep "polls without room\|polls at the cap" sim_no_room.log; tail -1 sim_no_room.log; exit $$status
