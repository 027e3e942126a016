# Line, branch and user coverage: the tests of make test, built again under Verilator

COV_BUILD := $(BUILD)/coverage
COV_DIR := $(CW_ROOT)/dv/coverage
COV_VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COV_CXX_JOBS ?= $(shell nproc)
COV_THRESHOLD ?= 90
# The top-level runs take this seed, which make test then leaves out for them
COV_SEED ?= 3

# Testbench code is held to no lint rule here; make lint checks the RTL.
# A bind to a signal that the RTL no longer has must stop the build, because
# Verilator would make it an undriven net, which reads 0 or, from the random
# reset, a constant 1, so a cover point could read as hit. Variables start
# from random values, drawn at run time from the run's seed.
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style -Wno-WIDTH --timescale 1ns/1ps \
	-Werror-IMPLICIT -j $(COV_CXX_JOBS) --output-groups 12 --x-assign unique --x-initial unique
# Unit testbenches run for seconds, so their C++ is compiled for build time.
# The top level keeps the default optimization where its runs spend their
# time, and compiles its run-once code without it: the function that sets up
# the coverage points alone took minutes at the default.
COV_QUICK_CXX := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_TOP_CXX := -MAKEFLAGS "OPT_SLOW=-O0"
COV_VLT := $(COV_BUILD)/exclusions.vlt
# every build takes every cover file; a bind to a module outside the build is ignored
COV_COVERS := $(sort $(wildcard $(CW_ROOT)/dv/checkers/cw_*_cover.sv))
COV_DATS :=
COV_TIMED := $(PYTHON) $(CW_ROOT)/dv/timed.py --record

.PHONY: coverage coverage-builds

$(COV_VLT): $(COV_DIR)/exclusions.txt $(COV_DIR)/report.py
	@mkdir -p $(COV_BUILD)
	$(PYTHON) $(COV_DIR)/report.py --root $(CW_ROOT) --exclusions $< --write-vlt $@

# Arguments: build name, top module, file list, further Verilator arguments
define cov_build
$(COV_BUILD)/$(1)/V$(2): $(COV_VLT) $(COV_COVERS)
	@rm -rf $(COV_BUILD)/$(1) && mkdir -p $(COV_BUILD)/$(1)
	@echo "coverage build $(1)"
	@cd $(CW_ROOT) && $(COV_TIMED) $(COV_BUILD)/$(1)/time.txt -- \
		$(COV_VERILATOR) $(COV_FLAGS) $(if $(filter top%,$(1)),$(COV_TOP_CXX),$(COV_QUICK_CXX)) \
		-Mdir $(COV_BUILD)/$(1) $(COV_VLT) \
		$(4) -F $(3) $(COV_COVERS) --top-module $(2) > $(COV_BUILD)/$(1)/build.log 2>&1 || \
		{ grep -m 20 '%Error' $(COV_BUILD)/$(1)/build.log; echo "coverage build $(1) failed"; exit 1; }; \
		echo "coverage build $(1): $$$$(cat $(COV_BUILD)/$(1)/time.txt) (wall and CPU seconds)"
coverage-builds: $(COV_BUILD)/$(1)/V$(2)
endef

# Arguments: run name, build name, top module, preparation, simulator
# arguments, check after the run. A run passes on exit 0 and its
# "N passed, 0 failed" line, as in make test. A run listed in
# dv/known_failures.txt as coverage-<run> may fail; it then leaves an empty
# data file, which the merge skips.
define cov_run
$(COV_BUILD)/dat/$(1).dat: $(COV_BUILD)/$(2)/V$(3)
	@rm -rf $(COV_BUILD)/run/$(1) && mkdir -p $(COV_BUILD)/run/$(1) $(COV_BUILD)/dat
	@cd $(COV_BUILD)/run/$(1) && $(if $(4),$(4),true) > prepare.log 2>&1 || { cat prepare.log; exit 1; }
	@cd $(COV_BUILD)/run/$(1) && $(COV_TIMED) time.txt -- \
		$(COV_BUILD)/$(2)/V$(3) +verilator+coverage+file+run.dat +verilator+rand+reset+2 $(5) > run.log 2>&1; status=$$$$?; \
		echo "coverage run $(1): $$$$(cat time.txt) (wall and CPU seconds), $$$$(grep -E '^[0-9]+ passed, [0-9]+ failed' run.log | tail -n 1)"; \
		if test $$$$status -eq 0 && grep -qE '^[0-9]+ passed, 0 failed' run.log; then \
		  cd $(COV_BUILD)/run/$(1) && { $(if $(6),$(6),true); } > check.log 2>&1 || { cat check.log; exit 1; }; \
		  test -s run.dat || { echo "coverage run $(1) wrote no data"; exit 1; }; \
		  mv run.dat $$@; \
		elif grep -q '^coverage-$(1),' $(CW_ROOT)/dv/known_failures.txt; then \
		  echo "coverage run $(1) failed, a known failure: its data is left out"; : > $$@; \
		else \
		  grep -m 20 -E 'ERROR|FATAL|Error|error' run.log; echo "coverage run $(1) failed"; exit 1; \
		fi
COV_DATS += $(COV_BUILD)/dat/$(1).dat
endef

# Top level: the default test build, made once, whose runs pick their test
# with +TEST. The tests come from TOP_COV_TESTS and CTL_COV_TESTS on COV_SEED,
# which make test leaves out for them. The test fragments are read after this
# one, so the runs are pattern rules and their list is expanded a second time.
COV_TOP_F := $(CW_ROOT)/dv/top/tb.f -F $(CW_ROOT)/rtl/top/olt.f
COV_TOP_SOURCES := $(wildcard $(CW_ROOT)/dv/top/*.sv $(CW_ROOT)/dv/top/tests/*.svh $(CW_ROOT)/dv/common/*.sv*)
$(eval $(call cov_build,top,tb_top,$(COV_TOP_F),))
$(COV_BUILD)/top/Vtb_top: $(COV_TOP_SOURCES)

# Arguments: build, test, further arguments, check after the parity check
define cov_top_recipe
	@rm -rf $(COV_BUILD)/run/$(notdir $(basename $@)) && mkdir -p $(COV_BUILD)/run/$(notdir $(basename $@))
	@cd $(COV_BUILD)/run/$(notdir $(basename $@)) && $(COV_TIMED) time.txt -- \
		$(COV_BUILD)/$(1)/Vtb_top +verilator+coverage+file+run.dat +verilator+seed+$(COV_SEED) +verilator+rand+reset+2 \
		+TEST=$(2) +DUMP=cw.txt +KEYS=keys.txt $(3) > run.log 2>&1; status=$$?; \
		echo "coverage run $(notdir $(basename $@)) (test $(2), seed $(COV_SEED)): $$(cat time.txt) (wall and CPU seconds), $$(grep -E '^[0-9]+ passed, [0-9]+ failed' run.log | tail -n 1)"; \
		test $$status -eq 0 && grep -qE '^[0-9]+ passed, 0 failed' run.log || \
		{ grep -m 20 -E 'ERROR|FATAL|Error|error' run.log; echo "coverage run $(notdir $(basename $@)) failed"; exit 1; }
	@cd $(COV_BUILD)/run/$(notdir $(basename $@)) && $(PYTHON) $(CW_ROOT)/dv/top/check_codewords.py cw.txt --min-ds 362 $(4)
	@test -s $(COV_BUILD)/run/$(notdir $(basename $@))/run.dat || { echo "no coverage data from $@"; exit 1; }
	@mkdir -p $(COV_BUILD)/dat && mv $(COV_BUILD)/run/$(notdir $(basename $@))/run.dat $@
endef

$(COV_BUILD)/dat/top_%.dat: $(COV_BUILD)/top/Vtb_top
	$(call cov_top_recipe,top,$(or $(TOP_TEST_$*),$*),)

$(COV_BUILD)/dat/ctl_%.dat: $(COV_BUILD)/top/Vtb_top
	$(call cov_top_recipe,top,ctl_$*,)

$(COV_BUILD)/dat/ctl_crypt.dat: $(COV_BUILD)/top/Vtb_top
	$(call cov_top_recipe,top,ctl_crypt,,&& $(PYTHON) $(CW_ROOT)/dv/top/check_keystream.py keys.txt --min-ds 1000 --min-us 100)

COV_TOP_DATS = $(patsubst %,$(COV_BUILD)/dat/top_%.dat,$(TOP_COV_TESTS) $(TOP_PORT_TESTS)) \
	$(patsubst %,$(COV_BUILD)/dat/ctl_%.dat,$(CTL_COV_TESTS))

# Unit testbenches, with the runs of their make test targets that need no other build
$(eval $(call cov_build,aes,tb_aes,$(CW_ROOT)/dv/aes/tb_aes.f,))
$(foreach seed,1 2 3,$(eval $(call cov_run,aes_$(seed),aes,tb_aes,$(PYTHON) $(CW_ROOT)/dv/aes/aes_vectors.py --out vectors --seed $(seed) --onus 128,+verilator+seed+$(seed) +vectors=vectors,)))

$(eval $(call cov_build,bwa,tb_bwa,$(CW_ROOT)/dv/bwa/tb_bwa.f,))
$(eval $(call cov_run,bwa,bwa,tb_bwa,,+verilator+seed+1,))
$(eval $(call cov_build,bwa_small,tb_bwa_small,$(CW_ROOT)/dv/bwa/tb_bwa.f,))
$(eval $(call cov_run,bwa_small,bwa_small,tb_bwa_small,,+verilator+seed+1,))

# Arguments: run name, build, rate, hard, ready, vector options, further arguments
define cov_dec_run
$(call cov_run,dec_$(1),$(2),tb_dec,$(PYTHON) $(CW_ROOT)/dv/dec/dec_vectors.py gen --out . --name $(1) $(6),+verilator+seed+1 +stim=$(1).stim +out=$(1).out +rate=$(3) +hard=$(4) +ready=$(5) $(7),$(PYTHON) $(CW_ROOT)/dv/dec/dec_vectors.py score --out . --name $(1) $(6))
endef
$(eval $(call cov_build,dec_p2,tb_dec,$(CW_ROOT)/dv/dec/tb_dec.f,-GDEC_P=2))
$(eval $(call cov_build,dec_p8,tb_dec,$(CW_ROOT)/dv/dec/tb_dec.f,-GDEC_P=8))
$(eval $(call cov_dec_run,p2_hard,dec_p2,10,1,70,--fixed --codewords 60 --seed 11 --channel hard --ber 1e-2 --lengths mixed --empty 0.3 --gap 300))
$(eval $(call cov_dec_run,p2_cap,dec_p2,10,1,100,--fixed --codewords 30 --seed 14 --channel hard --ber 5e-2 --lengths captail --expect nodrop))
$(eval $(call cov_dec_run,p8_soft,dec_p8,25,0,80,--fixed --codewords 120 --seed 12 --channel soft --ber 2.1e-2 --lengths mixed --empty 0.2 --gap 100))
$(eval $(call cov_dec_run,p8_cap,dec_p8,25,1,100,--fixed --codewords 40 --seed 13 --channel hard --ber 5e-2 --lengths captail --expect nodrop))
$(eval $(call cov_dec_run,p8_reset,dec_p8,25,1,80,--fixed --codewords 30 --seed 31 --channel hard --ber 1e-2 --lengths mixed --empty 0.2,+reset_item=15))
$(eval $(call cov_dec_run,p8_overflow,dec_p8,25,1,100,--fixed --codewords 40 --seed 16 --channel hard --ber 1e-2 --lengths mixed --empty 1.0 --expect overflow,+stall_items=-1))
$(eval $(call cov_dec_run,p8_short,dec_p8,25,0,80,--fixed --codewords 40 --seed 17 --channel soft --ber 2.1e-2 --lengths mixed --short 0.4 --empty 0.2 --gap 400))
$(eval $(call cov_dec_run,p8_stall,dec_p8,25,1,15,--fixed --codewords 30 --seed 15 --channel hard --ber 5e-2 --lengths mixed --empty 0.3 --expect none))
$(eval $(call cov_dec_run,p8_rest,dec_p8,25,1,70,--fixed --codewords 36 --seed 18 --channel hard --ber 1e-2 --lengths mixed --empty 0.2 --rest 0.5 --rest-counts 1:4:180:2:7))
$(eval $(call cov_dec_run,p8_runs,dec_p8,25,1,100,--fixed --seed 19 --channel hard --ber 1e-2 --scenario runs --expect none))
$(eval $(call cov_dec_run,p2_forced,dec_p2,25,1,100,--fixed --codewords 40 --seed 51 --channel hard --ber 5e-3 --lengths full --expect none --forced-cases))

$(eval $(call cov_build,dsf_build,tb_dsf_build,$(CW_ROOT)/dv/dsf/tb_dsf_build.f,))
$(eval $(call cov_build,dsf_phy,tb_dsf_phy,$(CW_ROOT)/dv/dsf/tb_dsf_phy.f,))
$(eval $(call cov_run,dsf_build_crypt,dsf_build,tb_dsf_build,,+verilator+seed+1 +frames=3 +crypt=1,))
$(eval $(call cov_run,dsf_build_clear,dsf_build,tb_dsf_build,,+verilator+seed+2 +frames=3 +crypt=0,))
$(eval $(call cov_run,dsf_build_end_fill,dsf_build,tb_dsf_build,,+verilator+seed+8 +frames=3 +end_fill,))
$(eval $(call cov_run,dsf_build_reset,dsf_build,tb_dsf_build,,+verilator+seed+4 +frames=2 +reset_at=15000,))
$(eval $(call cov_run,dsf_build_end_cut1,dsf_build,tb_dsf_build,,+verilator+seed+14 +frames=3 +end_fill +end_lanes=2,))
$(eval $(call cov_run,dsf_build_end_cut2,dsf_build,tb_dsf_build,,+verilator+seed+15 +frames=3 +end_fill +end_lanes=3,))
$(eval $(call cov_run,dsf_build_full_maps,dsf_build,tb_dsf_build,,+verilator+seed+16 +frames=3 +full_maps,))
$(eval $(call cov_run,dsf_phy_regular,dsf_phy,tb_dsf_phy,,+verilator+seed+1 +frames=2 +ready=0 +source=0,))
$(eval $(call cov_run,dsf_phy_bursty,dsf_phy,tb_dsf_phy,,+verilator+seed+2 +frames=2 +ready=1 +source=0,))
$(eval $(call cov_run,dsf_phy_regular_paced,dsf_phy,tb_dsf_phy,,+verilator+seed+3 +frames=2 +ready=0 +source=1,))
$(eval $(call cov_run,dsf_phy_bursty_paced,dsf_phy,tb_dsf_phy,,+verilator+seed+4 +frames=2 +ready=1 +source=1,))
$(eval $(call cov_run,dsf_phy_reset,dsf_phy,tb_dsf_phy,,+verilator+seed+5 +frames=2 +ready=1 +source=1 +reset_at=20000,))
$(eval $(call cov_run,dsf_phy_short_frames,dsf_phy,tb_dsf_phy,,+verilator+seed+9 +frames=300 +ready=2 +source=0 +short_frames,))

COV_DSQ_TESTS := cfg order order_small order_exact threshold exhaust collide reset random rate share remap edges
$(eval $(call cov_build,dsq,tb_dsq,$(CW_ROOT)/dv/dsq/tb_dsq.f,))
$(foreach test,$(COV_DSQ_TESTS),$(eval $(call cov_run,dsq_$(test),dsq,tb_dsq,,+verilator+seed+1 +test=$(test),)))

$(eval $(call cov_build,enc,tb_enc,$(CW_ROOT)/dv/enc/tb_enc.f,))
$(eval $(call cov_run,enc_frame,enc,tb_enc,,+verilator+seed+1 +sent=sent.txt +out=out.txt,$(PYTHON) $(CW_ROOT)/dv/enc/check_enc.py sent.txt out.txt))
$(eval $(call cov_run,enc_short,enc,tb_enc,,+verilator+seed+2 +full_frame=0 +sent=sent.txt +out=out.txt,$(PYTHON) $(CW_ROOT)/dv/enc/check_enc.py sent.txt out.txt))

$(eval $(call cov_build,msg,tb_msg,$(CW_ROOT)/dv/msg/msg.f,))
$(foreach seed,1 2 3,$(eval $(call cov_run,msg_$(seed),msg,tb_msg,,+verilator+seed+$(seed) +seed=$(seed),)))

$(eval $(call cov_build,reg,tb_reg,$(CW_ROOT)/dv/reg/tb_reg.f,))
$(eval $(call cov_run,reg,reg,tb_reg,,+verilator+seed+1,))
$(eval $(call cov_build,reg_all,tb_reg_all,$(CW_ROOT)/dv/reg/tb_reg.f,))
$(eval $(call cov_run,reg_all,reg_all,tb_reg_all,,+verilator+seed+1,))
$(eval $(call cov_build,stat,tb_stat,$(CW_ROOT)/dv/reg/tb_stat.f,))
$(eval $(call cov_run,stat,stat,tb_stat,,+verilator+seed+1,))
$(eval $(call cov_build,dsq_shadow,tb_dsq_shadow,$(CW_ROOT)/dv/reg/tb_dsq_shadow.f,))
$(eval $(call cov_run,dsq_shadow,dsq_shadow,tb_dsq_shadow,,+verilator+seed+1,))

$(eval $(call cov_build,rng,tb_rng,$(CW_ROOT)/dv/rng/tb_rng.f,))
$(foreach seed,2 4,$(eval $(call cov_run,rng_$(seed),rng,tb_rng,,+verilator+seed+$(seed) +seed=$(seed),)))

$(eval $(call cov_build,usa,tb_usa,$(CW_ROOT)/dv/usa/tb_usa.f,))
$(foreach seed,1 2 3 4,$(eval $(call cov_run,usa_$(seed),usa,tb_usa,,+verilator+seed+$(seed) +seed=$(seed),)))

$(eval $(call cov_build,usd,tb_usd,$(CW_ROOT)/dv/usd/usd.f,))
$(foreach seed,1 2 3,$(eval $(call cov_run,usd_$(seed),usd,tb_usd,,+verilator+seed+$(seed) +seed=$(seed),)))

$(eval $(call cov_build,ram,tb_ram,$(CW_ROOT)/dv/ram/tb_ram.f,))
$(eval $(call cov_run,ram,ram,tb_ram,,+verilator+seed+1,))

$(eval $(call cov_build,common,tb_common,$(CW_ROOT)/dv/lib/tb_common.f,))
$(eval $(call cov_run,common,common,tb_common,$(PYTHON) $(CW_ROOT)/dv/lib/hec_vectors.py hec.txt 3000 11,+verilator+seed+1 +hec=hec.txt,))

# Merge, annotate, then sum per unit against the thresholds
.SECONDEXPANSION:
coverage: $$(COV_TOP_DATS) $(COV_DATS)
	@cd $(CW_ROOT) && $(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat \
		$$(for file in $(COV_TOP_DATS) $(COV_DATS); do test -s $$file && echo $$file; done) > $(COV_BUILD)/merge.log 2>&1 || \
		{ cat $(COV_BUILD)/merge.log; exit 1; }
	@cd $(CW_ROOT) && $(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat >> $(COV_BUILD)/merge.log 2>&1 || \
		{ cat $(COV_BUILD)/merge.log; exit 1; }
	@rm -rf $(COV_BUILD)/annotated
	@cd $(CW_ROOT) && $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat >> $(COV_BUILD)/merge.log 2>&1 || \
		{ cat $(COV_BUILD)/merge.log; exit 1; }
	@cd $(CW_ROOT) && $(PYTHON) $(COV_DIR)/report.py $(COV_BUILD)/merged.info --root $(CW_ROOT) \
		--exclusions $(COV_DIR)/exclusions.txt --known $(COV_DIR)/known_misses.txt \
		--threshold $(COV_THRESHOLD) --summary $(COV_BUILD)/summary.txt
	@cd $(CW_ROOT) && $(PYTHON) $(COV_DIR)/covers.py $(COV_BUILD)/merged.dat --root $(CW_ROOT) --waivers $(COV_DIR)/cover_waivers.txt \
		--summary $(COV_BUILD)/covers.txt --runs $(COV_TOP_DATS) $(COV_DATS)
	@$(PYTHON) $(CW_ROOT)/dv/timed.py --table $(COV_BUILD)/times.txt --base $(COV_BUILD) \
		$(wildcard $(COV_BUILD)/*/time.txt $(COV_BUILD)/run/*/time.txt) && tail -n 1 $(COV_BUILD)/times.txt
