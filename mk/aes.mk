# AES unit: testbench runs with vectors from the cryptography package, lint tops

AES_BUILD := $(BUILD)/aes
AES_TB := $(CW_ROOT)/dv/aes/tb_aes.f
AES_VECTORS := $(PYTHON) $(CW_ROOT)/dv/aes/aes_vectors.py
AES_SEEDS ?= 1 2

UNIT_TESTS += test-aes
LINT_TOPS += cw_aes:rtl/aes/aes.f
LINT_TOPS += cw_aes:rtl/aes/aes.f:ONU_COUNT=16
LINT_TOPS += cw_aes:rtl/aes/aes.f:ONU_COUNT=256

.PHONY: test-aes aes-verilator

# $(1) seed, $(2) run name, $(3) further simulator options, $(4) ONUs
define aes_run
	rm -rf $(AES_BUILD)/$(2) && mkdir -p $(AES_BUILD)/$(2)
	$(AES_VECTORS) --out $(AES_BUILD)/$(2)/vectors --seed $(1) --onus $(4)
	cd $(AES_BUILD)/$(2) && $(SIM) $(SIM_FLAGS) -F $(AES_TB) --top tb_aes --seed $(1) $(3) \
	  +vectors=vectors > run.log 2>&1; status=$$?; grep '^tb_aes' run.log; tail -n 1 run.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed$$' run.log || \
	  { grep -m 20 -E 'ERROR|FATAL|Error' run.log; exit 1; }

endef

# the last run starts the design from a random state
test-aes:
	$(foreach seed,$(AES_SEEDS),$(call aes_run,$(seed),seed$(seed),,128))
	$(call aes_run,3,random_start,$(call SIM_RANDOM_INIT,3,cw_aes),128)
	$(call aes_run,4,onus16,+define+AES_ONUS=16,16)
	$(call aes_run,5,onus256,+define+AES_ONUS=256,256)

# the testbench under Verilator, for line and branch coverage later
aes-verilator:
	rm -rf $(AES_BUILD)/verilator && mkdir -p $(AES_BUILD)/verilator
	$(AES_VECTORS) --out $(AES_BUILD)/verilator/vectors --seed 4 --onus 128
	cd $(AES_BUILD)/verilator && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps -F $(AES_TB) --top-module tb_aes -Mdir obj -o tb_aes > build.log 2>&1 || \
	  { tail -n 30 build.log; exit 1; }
	cd $(AES_BUILD)/verilator && ./obj/tb_aes +vectors=vectors > run.log 2>&1; status=$$?; \
	  grep -E '^tb_aes|^[0-9]+ passed' run.log; \
	  test $$status -eq 0 && grep -qE '^[0-9]+ passed, 0 failed$$' run.log
