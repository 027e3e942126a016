# Message engine: unit testbench and lint tops

MSG_BUILD := $(BUILD)/msg
MSG_SEEDS ?= 1 2

UNIT_TESTS += test-msg test-msg-stage
LINT_TOPS += cw_msg:rtl/msg/msg.f
LINT_TOPS += cw_msg:rtl/msg/msg.f:ONU_COUNT=16
LINT_TOPS += cw_msg:rtl/msg/msg.f:ONU_COUNT=256

.PHONY: test-msg test-msg-stage

define msg_run
	mkdir -p $(MSG_BUILD)/seed$(1)$(3)
	cd $(MSG_BUILD)/seed$(1)$(3) && $(SIM) $(SIM_FLAGS) $(2) -F $(CW_ROOT)/dv/msg/msg.f --top tb_msg --seed $(1) > run.log 2>&1; \
	  status=$$?; tail -n 1 run.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed$$' run.log || { grep -m 20 -E 'ERROR|FATAL|Error' run.log; exit 1; }

endef

# the third run starts the design from a random state; the last is the
# 256-ONU build, whose tests need ONU 255
test-msg:
	$(foreach seed,$(MSG_SEEDS),$(call msg_run,$(seed)))
	$(call msg_run,3,$(call SIM_RANDOM_INIT,3,cw_msg),_random_start)
	$(call msg_run,4,-GONU_COUNT=256,_256)

# a full sweep with the skid buffer in front of the framer, once
test-msg-stage:
	$(call msg_run,1,+test=stage_limit,_stage)

.PHONY: msg-verilator

# the same testbench under Verilator, which later measures coverage
msg-verilator:
	mkdir -p $(MSG_BUILD)/verilator
	verilator --binary --timing --assert -Wno-fatal -F $(CW_ROOT)/dv/msg/msg.f --top-module tb_msg \
	  -Mdir $(MSG_BUILD)/verilator/obj -o tb_msg > $(MSG_BUILD)/verilator/build.log 2>&1 || \
	  { tail -n 30 $(MSG_BUILD)/verilator/build.log; exit 1; }
	cd $(MSG_BUILD)/verilator && ./obj/tb_msg +seed=1 > run.log 2>&1; status=$$?; grep -E "passed, [0-9]+ failed$$" run.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed$$' run.log
