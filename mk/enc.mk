# LDPC encoder: unit testbench, NumPy check of every codeword

ENC_BUILD := $(BUILD)/enc
ENC_TB := $(CW_ROOT)/dv/enc/tb_enc.f
ENC_CHECK := $(PYTHON) $(CW_ROOT)/dv/enc/check_enc.py

LINT_TOPS += cw_enc:rtl/enc/enc.f
UNIT_TESTS += test-enc

.PHONY: test-enc test-enc-vl

# one full TC frame at full rate, then a random start state run with short frames
test-enc:
	@mkdir -p $(ENC_BUILD)
	cd $(ENC_BUILD) && $(SIM) $(SIM_FLAGS) -F $(ENC_TB) --top tb_enc --seed 1 +sent=sent.txt +out=out.txt > sim.log 2>&1; status=$$?; tail -4 sim.log; exit $$status
	$(ENC_CHECK) $(ENC_BUILD)/sent.txt $(ENC_BUILD)/out.txt
	cd $(ENC_BUILD) && $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,7,cw_enc) -F $(ENC_TB) --top tb_enc --seed 2 +full_frame=0 +sent=sent_random.txt +out=out_random.txt > sim_random.log 2>&1; status=$$?; tail -1 sim_random.log; exit $$status
	$(ENC_CHECK) $(ENC_BUILD)/sent_random.txt $(ENC_BUILD)/out_random.txt

# the same testbench compiled by Verilator, outside make test because make
# coverage builds and runs it
test-enc-vl:
	@mkdir -p $(ENC_BUILD)/vl
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module tb_enc -F $(ENC_TB) -Mdir $(ENC_BUILD)/vl -o tb_enc > $(ENC_BUILD)/vl_build.log 2>&1 || { tail -20 $(ENC_BUILD)/vl_build.log; exit 1; }
	cd $(ENC_BUILD) && ./vl/tb_enc +verilator+seed+3 +full_frame=0 +sent=sent_vl.txt +out=out_vl.txt > sim_vl.log 2>&1; status=$$?; grep "passed" sim_vl.log; exit $$status
	$(ENC_CHECK) $(ENC_BUILD)/sent_vl.txt $(ENC_BUILD)/out_vl.txt
