# Downstream queue manager: unit testbench

DSQ_BUILD := $(BUILD)/dsq
DSQ_TB := $(CW_ROOT)/dv/dsq

UNIT_TESTS += test-dsq test-dsq-hold
LINT_TOPS += cw_dsq:rtl/dsq/dsq.f
LINT_TOPS += cw_dsq:rtl/dsq/dsq.f:ONU_COUNT=16
LINT_TOPS += cw_dsq:rtl/dsq/dsq.f:ONU_COUNT=256
LINT_TOPS += cw_dsq:rtl/dsq/dsq.f:DSQ_CELLS=1024

# Testbench arithmetic mixes int and longint on purpose; make lint holds the
# RTL to the width rules.
DSQ_VERILATOR_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-WIDTH

# one simulator run: log name, test, seed, extra arguments
# A run passes only if it exits 0 and prints its "N passed, 0 failed" line.
define dsq_sim
	@cd $(DSQ_BUILD) && $(SIM) $(SIM_FLAGS) -F $(DSQ_TB)/tb_dsq.f --top tb_dsq --seed $(3) \
	  +test=$(2) $(4) > $(1).log 2>&1; status=$$?; \
	grep -E '^(rate|share|collide|cfg|init):' $(1).log || true; \
	printf '%-22s %s\n' $(1) "$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1).log | tail -n 1)"; \
	if [ $$status -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$$' $(1).log; then \
	  echo "FAIL $(1): see $(DSQ_BUILD)/$(1).log"; exit 1; fi
endef

.PHONY: test-dsq test-dsq-hold target-dsq

test-dsq:
	@mkdir -p $(DSQ_BUILD)
	$(call dsq_sim,cfg,cfg,1,)
	$(call dsq_sim,order,order,2,)
	$(call dsq_sim,order_small,order_small,17,)
	$(call dsq_sim,order_exact,order_exact,18,)
	$(call dsq_sim,threshold,threshold,3,)
	$(call dsq_sim,exhaust,exhaust,4,)
	$(call dsq_sim,collide,collide,5,)
	$(call dsq_sim,reset,reset,6,)
	$(call dsq_sim,random,random,7,)
	$(call dsq_sim,rate,rate,8,)
	$(call dsq_sim,share,share,9,)
	$(call dsq_sim,remap,remap,19,)
	$(call dsq_sim,edges,edges,20,)
	$(call dsq_sim,random_start,random,10,$(call SIM_RANDOM_INIT,10,cw_dsq))
	$(call dsq_sim,order_onu16,order,11,-G ONU_COUNT=16)
	$(call dsq_sim,random_onu16,random,12,-G ONU_COUNT=16)
	$(call dsq_sim,order_onu256,order,13,-G ONU_COUNT=256)
	$(call dsq_sim,random_onu256,random,14,-G ONU_COUNT=256)
	$(call dsq_sim,exhaust_small,exhaust,15,-G ONU_COUNT=16 -G DSQ_CELLS=1024)
	$(call dsq_sim,random_small,random,16,-G ONU_COUNT=16 -G DSQ_CELLS=1024)
	$(call dsq_sim,remap_small,remap,26,-G ONU_COUNT=16 -G DSQ_CELLS=1024)
	$(call dsq_sim,edges_small,edges,27,-G ONU_COUNT=16 -G DSQ_CELLS=1024)

# HOLD toggled while frames leave
test-dsq-hold:
	@mkdir -p $(DSQ_BUILD)
	$(call dsq_sim,hold_toggle,hold_toggle,28,)

# longer runs and the Verilator build, outside CI
target-dsq:
	@mkdir -p $(DSQ_BUILD)
	$(call dsq_sim,random_long1,random_long,21,)
	$(call dsq_sim,random_long2,random_long,22,-G ONU_COUNT=256)
	$(call dsq_sim,random_long3,random_long,23,-G ONU_COUNT=16 -G DSQ_CELLS=1024)
	$(call dsq_sim,reset_long,reset,24,)
	$(call dsq_sim,order_long,order,25,)
	@cd $(DSQ_BUILD) && verilator $(DSQ_VERILATOR_FLAGS) --Mdir obj_tb_dsq -F $(DSQ_TB)/tb_dsq.f \
	  --top-module tb_dsq > verilate.log 2>&1 || { echo "FAIL Verilator build of tb_dsq"; exit 1; }
	@cd $(DSQ_BUILD) && for test in cfg order order_small order_exact threshold exhaust collide reset rate remap edges; do \
	  obj_tb_dsq/Vtb_dsq +test=$$test > verilator_$$test.log 2>&1; status=$$?; \
	  printf '%-22s %s\n' "$$test (Verilator)" "$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' verilator_$$test.log | tail -n 1)"; \
	  if [ $$status -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$$' verilator_$$test.log; then \
	    echo "FAIL $$test under Verilator"; exit 1; fi; done
