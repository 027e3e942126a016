# LDPC decoder: short unit runs and the 2,000-codeword comparison with the NumPy decoder

DEC_BUILD := $(BUILD)/dec
DEC_TB := $(CW_ROOT)/dv/dec/tb_dec.f
DEC_VECTORS := $(PYTHON) $(CW_ROOT)/dv/dec/dec_vectors.py

LINT_TOPS += cw_dec:rtl/dec/dec.f cw_dec:rtl/dec/dec.f:DEC_P=4 cw_dec:rtl/dec/dec.f:DEC_P=2

.PHONY: test-dec target-dec

# $(1) run name, $(2) P, $(3) line rate in Gb/s, $(4) hard-decision receiver,
# $(5) percent of cycles with output ready, $(6) vector options,
# $(7) further simulator options
define dec_run
	mkdir -p $(DEC_BUILD)/$(1)
	rm -f $(DEC_BUILD)/$(1).out
	$(DEC_VECTORS) gen --out $(DEC_BUILD) --name $(1) $(6)
	cd $(DEC_BUILD)/$(1) && $(SIM) $(SIM_FLAGS) -F $(DEC_TB) --top tb_dec -GDEC_P=$(2) --seed 1 \
	  +stim=../$(1).stim +out=../$(1).out +rate=$(3) +hard=$(4) +ready=$(5) $(7) > sim.log 2>&1; \
	  status=$$?; grep '^tb_dec\|passed\|Error\|ERROR\|FATAL' sim.log; exit $$status
	$(DEC_VECTORS) score --out $(DEC_BUILD) --name $(1) $(6)
endef

# Each run is a target of its own, so that make test runs them side by side.
# A run's settings are P, line rate, hard-decision receiver and ready percent
# (DEC_RUN_), vector options (DEC_VECTORS_) and plusargs (DEC_PLUSARGS_).
# make coverage runs the P = 8 runs with the same settings under Verilator,
# in place of make test.
DEC_TEST_RUNS := p2_hard p8_soft p8_cap p2_cap p8_reset p8_overflow p8_short p8_stall p8_rest p8_runs p2_forced
DEC_COV_RUNS := $(filter p8_%,$(DEC_TEST_RUNS))

DEC_RUN_p2_hard := 2 10 1 70
DEC_VECTORS_p2_hard := --fixed --codewords 60 --seed 11 --channel hard --ber 1e-2 --lengths mixed --empty 0.3 --gap 300
DEC_RUN_p8_soft := 8 25 0 80
DEC_VECTORS_p8_soft := --fixed --codewords 120 --seed 12 --channel soft --ber 2.1e-2 --lengths mixed --empty 0.2 --gap 100
DEC_RUN_p8_cap := 8 25 1 100
DEC_VECTORS_p8_cap := --fixed --codewords 40 --seed 13 --channel hard --ber 5e-2 --lengths captail --expect nodrop
DEC_RUN_p2_cap := 2 10 1 100
DEC_VECTORS_p2_cap := --fixed --codewords 30 --seed 14 --channel hard --ber 5e-2 --lengths captail --expect nodrop
DEC_RUN_p8_reset := 8 25 1 80
DEC_VECTORS_p8_reset := --fixed --codewords 30 --seed 31 --channel hard --ber 1e-2 --lengths mixed --empty 0.2
DEC_PLUSARGS_p8_reset := +reset_item=15
DEC_RUN_p8_overflow := 8 25 1 100
DEC_VECTORS_p8_overflow := --fixed --codewords 40 --seed 16 --channel hard --ber 1e-2 --lengths mixed --empty 1.0 --expect overflow
DEC_PLUSARGS_p8_overflow := +stall_items=-1
DEC_RUN_p8_short := 8 25 0 80
DEC_VECTORS_p8_short := --fixed --codewords 40 --seed 17 --channel soft --ber 2.1e-2 --lengths mixed --short 0.4 --empty 0.2 --gap 400
DEC_RUN_p8_stall := 8 25 1 15
DEC_VECTORS_p8_stall := --fixed --codewords 30 --seed 15 --channel hard --ber 5e-2 --lengths mixed --empty 0.3 --expect none
DEC_RUN_p8_rest := 8 25 1 70
DEC_VECTORS_p8_rest := --fixed --codewords 36 --seed 18 --channel hard --ber 1e-2 --lengths mixed --empty 0.2 --rest 0.5 --rest-counts 1:4:180:2:7
DEC_RUN_p8_runs := 8 25 1 100
DEC_VECTORS_p8_runs := --fixed --seed 19 --channel hard --ber 1e-2 --scenario runs --expect none
# P = 2 paced at 25 Gb/s, past its 10 Gb/s rating, so that most codewords are
# forced at random points of their decoding, before and after they converge
DEC_RUN_p2_forced := 2 25 1 100
DEC_VECTORS_p2_forced := --fixed --codewords 40 --seed 51 --channel hard --ber 5e-3 --lengths full --expect none --forced-cases
# the simulator's run of p8_soft starts the decoder from a random state
DEC_START_p8_soft = $(call SIM_RANDOM_INIT,7,cw_dec)

UNIT_TESTS += $(addprefix test-dec-,$(DEC_TEST_RUNS)) test-dec-check
COV_TESTS += $(addprefix test-dec-,$(DEC_COV_RUNS))

.PHONY: $(addprefix test-dec-,$(DEC_TEST_RUNS)) test-dec-check

test-dec: $(addprefix test-dec-,$(DEC_TEST_RUNS)) test-dec-check

$(addprefix test-dec-,$(DEC_TEST_RUNS)): test-dec-%:
	$(call dec_run,$*,$(word 1,$(DEC_RUN_$*)),$(word 2,$(DEC_RUN_$*)),$(word 3,$(DEC_RUN_$*)),$(word 4,$(DEC_RUN_$*)),$(DEC_VECTORS_$*),$(DEC_PLUSARGS_$*) $(DEC_START_$*))

# coverage runs at P = 8, every one from random reset
$(eval $(call cov_build,dec_p8,tb_dec,$(CW_ROOT)/dv/dec/tb_dec.f,-GDEC_P=8))
$(foreach run,$(DEC_COV_RUNS),$(eval $(call cov_run,dec_$(run),dec_p8,tb_dec, \
	$(DEC_VECTORS) gen --out . --name $(run) $(DEC_VECTORS_$(run)), \
	+verilator+seed+1 +stim=$(run).stim +out=$(run).out +rate=$(word 2,$(DEC_RUN_$(run))) \
	+hard=$(word 3,$(DEC_RUN_$(run))) +ready=$(word 4,$(DEC_RUN_$(run))) $(DEC_PLUSARGS_$(run)), \
	$(DEC_VECTORS) score --out . --name $(run) $(DEC_VECTORS_$(run)))))

# The syndrome check alone, on output entries with one check of each row left
# unsatisfied, which the forced codewords of the runs above never leave
test-dec-check:
	mkdir -p $(DEC_BUILD)/check
	$(PYTHON) $(CW_ROOT)/dv/dec/check_vectors.py --out $(DEC_BUILD)/check/check.vec --seed 1
	cd $(DEC_BUILD)/check && for p in 2 4 8; do \
	  $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/dec/tb_dec_check.f --top tb_dec_check -GDEC_P=$$p --seed 1 \
	    +vectors=check.vec > sim_p$$p.log 2>&1; status=$$?; grep '^tb_dec_check\|passed\|Error\|ERROR\|FATAL' sim_p$$p.log; \
	  test $$status -eq 0 || exit 1; done

# each run is its own target, so make -k target-dec reports all of them
DEC_TARGET_RUNS := dec-p8-hard-2000 dec-p8-soft-2000 dec-p2-hard-2000 dec-p2-soft-2000 \
  dec-p4-hard-200 dec-p8-burst-2000 dec-p8-hard-edge dec-p8-soft-edge dec-p2-short

.PHONY: $(DEC_TARGET_RUNS)

target-dec: $(DEC_TARGET_RUNS)

dec-p8-hard-2000:
	$(call dec_run,p8_hard_2000,8,25,1,100,--codewords 2000 --fixed --seed 21 --channel hard --ber 1e-2 --lengths full)

dec-p8-soft-2000:
	$(call dec_run,p8_soft_2000,8,25,0,100,--codewords 2000 --fixed --seed 22 --channel soft --ber 2.1e-2 --lengths full)

dec-p2-hard-2000:
	$(call dec_run,p2_hard_2000,2,10,1,100,--codewords 2000 --fixed --seed 23 --channel hard --ber 1e-2 --lengths full)

dec-p2-soft-2000:
	$(call dec_run,p2_soft_2000,2,10,0,100,--codewords 2000 --fixed --seed 24 --channel soft --ber 2.1e-2 --lengths full)

dec-p4-hard-200:
	$(call dec_run,p4_hard_200,4,10,1,100,--codewords 200 --fixed --seed 26 --channel hard --ber 1e-2 --lengths mixed)

dec-p8-burst-2000:
	$(call dec_run,p8_burst_2000,8,25,1,100,--codewords 2000 --fixed --seed 25 --channel hard --ber 1e-2 --lengths burst3 --no-lost)

# past the specified error rates, where the reference decoder fails too; paced
# at 10 Gb/s so that every codeword gets its twelve iterations
dec-p8-hard-edge:
	$(call dec_run,p8_hard_edge,8,10,1,100,--codewords 300 --fixed --seed 41 --channel hard --ber 1.3e-2 --lengths full)

dec-p8-soft-edge:
	$(call dec_run,p8_soft_edge,8,10,0,100,--codewords 300 --fixed --seed 42 --channel soft --ber 2.6e-2 --lengths full)

# short codewords with erasures at P = 2 and the hard-decision receiver
dec-p2-short:
	$(call dec_run,p2_short,2,10,1,100,--fixed --codewords 40 --seed 27 --channel hard --ber 1e-2 --lengths mixed --short 0.25 --empty 0.2 --gap 1500 --expect none)

# the testbench under Verilator, which later measures coverage (P = 2, reset
# in mid-traffic, scored like the other runs)
dec-verilator:
	mkdir -p $(DEC_BUILD)/verilator
	rm -f $(DEC_BUILD)/vl_short.out
	$(DEC_VECTORS) gen --out $(DEC_BUILD) --name vl_short --codewords 12 --seed 51 --channel hard --ber 1e-2 --lengths mixed --empty 0.3
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -F $(DEC_TB) --top-module tb_dec -GDEC_P=2 \
	  -Mdir $(DEC_BUILD)/verilator/obj -o tb_dec > $(DEC_BUILD)/verilator/build.log 2>&1 || \
	  { tail -n 30 $(DEC_BUILD)/verilator/build.log; exit 1; }
	cd $(DEC_BUILD)/verilator && ./obj/tb_dec +stim=../vl_short.stim +out=../vl_short.out +rate=10 +hard=1 \
	  +ready=70 +reset_item=8 > run.log 2>&1; status=$$?; grep '^tb_dec\|passed' run.log; exit $$status
	$(DEC_VECTORS) score --out $(DEC_BUILD) --name vl_short --channel hard --fixed

.PHONY: dec-verilator

# Decoder load, outside make check: 2,000 full codewords back to back at a
# line rate (cycles between arrivals = 17,280 / (rate x 1e9 / 360e6)), or
# mixed lengths back to back at 10 Gb/s. Paces that had no forced stop keep
# the failure limit. The others are scored with nodrop, which still compares
# every forced codeword with the fixed-point model. p2-mixed and p2-mixed-s2
# each drop one codeword and fail (decoder notes, Limits).
DEC_LOAD_RUNS := p2-hard-10-s2 p2-soft-10-s2 p2-hard-11 p2-soft-11 p2-hard-12 p2-mixed p2-mixed-s2 \
  p4-hard-10 p4-soft-10 p4-hard-19 p4-hard-19-s2 p4-hard-20 p4-hard-20-s2 \
  p4-hard-22 p4-hard-25 p4-soft-20 p4-soft-20-s2 p4-soft-21 p4-soft-22 p4-mixed

DEC_HARD_LOAD := --codewords 2000 --fixed --channel hard --ber 1e-2
DEC_SOFT_LOAD := --codewords 2000 --fixed --channel soft --ber 2.1e-2

DEC_LOAD_p2-hard-10-s2 := 2 10 1 $(DEC_HARD_LOAD) --seed 66 --lengths full
DEC_LOAD_p2-soft-10-s2 := 2 10 0 $(DEC_SOFT_LOAD) --seed 67 --lengths full
DEC_LOAD_p2-hard-11 := 2 11 1 $(DEC_HARD_LOAD) --seed 61 --lengths full --expect nodrop
DEC_LOAD_p2-soft-11 := 2 11 0 $(DEC_SOFT_LOAD) --seed 64 --lengths full --expect nodrop
DEC_LOAD_p2-hard-12 := 2 12 1 $(DEC_HARD_LOAD) --seed 65 --lengths full --expect nodrop
DEC_LOAD_p2-mixed := 2 10 1 $(DEC_HARD_LOAD) --seed 68 --lengths mixed --expect nodrop
DEC_LOAD_p2-mixed-s2 := 2 10 1 $(DEC_HARD_LOAD) --seed 69 --lengths mixed --expect nodrop
DEC_LOAD_p4-hard-10 := 4 10 1 $(DEC_HARD_LOAD) --seed 79 --lengths full
DEC_LOAD_p4-soft-10 := 4 10 0 $(DEC_SOFT_LOAD) --seed 87 --lengths full
DEC_LOAD_p4-hard-19 := 4 19 1 $(DEC_HARD_LOAD) --seed 76 --lengths full
DEC_LOAD_p4-hard-19-s2 := 4 19 1 $(DEC_HARD_LOAD) --seed 89 --lengths full
DEC_LOAD_p4-hard-20 := 4 20 1 $(DEC_HARD_LOAD) --seed 72 --lengths full --expect nodrop
DEC_LOAD_p4-hard-20-s2 := 4 20 1 $(DEC_HARD_LOAD) --seed 78 --lengths full --expect nodrop
DEC_LOAD_p4-hard-22 := 4 22 1 $(DEC_HARD_LOAD) --seed 74 --lengths full --expect nodrop
DEC_LOAD_p4-hard-25 := 4 25 1 $(DEC_HARD_LOAD) --seed 75 --lengths full --expect nodrop
DEC_LOAD_p4-soft-20 := 4 20 0 $(DEC_SOFT_LOAD) --seed 83 --lengths full
DEC_LOAD_p4-soft-20-s2 := 4 20 0 $(DEC_SOFT_LOAD) --seed 85 --lengths full
DEC_LOAD_p4-soft-21 := 4 21 0 $(DEC_SOFT_LOAD) --seed 86 --lengths full --expect nodrop
DEC_LOAD_p4-soft-22 := 4 22 0 $(DEC_SOFT_LOAD) --seed 84 --lengths full --expect nodrop
DEC_LOAD_p4-mixed := 4 10 1 $(DEC_HARD_LOAD) --seed 88 --lengths mixed --expect nodrop

.PHONY: target-dec-load $(addprefix dec-load-,$(DEC_LOAD_RUNS))

target-dec-load: $(addprefix dec-load-,$(DEC_LOAD_RUNS))

$(addprefix dec-load-,$(DEC_LOAD_RUNS)): dec-load-%:
	$(call dec_run,load_$(subst -,_,$*),$(word 1,$(DEC_LOAD_$*)),$(word 2,$(DEC_LOAD_$*)),$(word 3,$(DEC_LOAD_$*)),100,$(wordlist 4,99,$(DEC_LOAD_$*)))
