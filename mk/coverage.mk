# Line, branch and user coverage: the tests of make test, built again under Verilator

COV_BUILD := $(BUILD)/coverage
COV_DIR := $(CW_ROOT)/dv/coverage
COV_VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COV_CXX_JOBS ?= $(shell nproc)
COV_THRESHOLD ?= 90
# seed of the top-level runs
COV_SEED ?= 3
# Every build compiles the same Verilator run-time files with the same flags,
# so a compiler cache in the build folder makes them once. Without ccache the
# builds still run, only longer.
COV_OBJCACHE ?= $(shell command -v ccache)
COV_CACHE_ENV := OBJCACHE=$(COV_OBJCACHE) CCACHE_DIR=$(COV_BUILD)/ccache CCACHE_BASEDIR=$(COV_BUILD) CCACHE_NOHASHDIR=true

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
# the coverage points alone takes minutes at the default.
COV_QUICK_CXX := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_TOP_CXX := -MAKEFLAGS "OPT_SLOW=-O0 OPT_GLOBAL=-O1"
# every build takes every cover file; a bind to a module outside the build is ignored
COV_COVERS := $(sort $(wildcard $(CW_ROOT)/dv/checkers/cw_*_cover.sv))
COV_DATS :=
COV_TIMED := $(PYTHON) $(CW_ROOT)/dv/timed.py --record

.PHONY: coverage coverage-builds coverage-top-builds

# Arguments: build name, top module, file list, further Verilator arguments.
# Each build writes its own coverage_off lines, so that no job of make -j
# waits on a shared one.
define cov_build
$(COV_BUILD)/$(1)/V$(2): $(COV_DIR)/exclusions.txt $(COV_DIR)/report.py $(COV_COVERS)
	@rm -rf $(COV_BUILD)/$(1) && mkdir -p $(COV_BUILD)/$(1)
	@echo "coverage build $(1)"
	@$(PYTHON) $(COV_DIR)/report.py --root $(CW_ROOT) --exclusions $(COV_DIR)/exclusions.txt \
		--write-vlt $(COV_BUILD)/$(1)/exclusions.vlt
	@cd $(CW_ROOT) && $(COV_CACHE_ENV) $(COV_TIMED) $(COV_BUILD)/$(1)/time.txt -- \
		$(COV_VERILATOR) $(COV_FLAGS) $(if $(filter top%,$(1)),$(COV_TOP_CXX),$(COV_QUICK_CXX)) \
		-Mdir $(COV_BUILD)/$(1) $(COV_BUILD)/$(1)/exclusions.vlt \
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

# Top level: each build below is made once, and its runs pick their test with
# +TEST, on COV_SEED and from random reset. A run is named by the make test
# target of its test, and make test leaves that target out, so that no test
# runs twice in make check. A test is added to the list of the build whose
# parameters its make test target uses, with one line:
#   COV_TOP_TESTS_top += test-top-<test>
# Its further simulator arguments go in COV_ARGS_<target> and a check of its
# dumps after the parity check in COV_CHECK_<target>. A run whose target is
# listed in dv/known_failures.txt may fail; it then leaves no data.
COV_TOP_BUILDS := top top_usr64k
COV_TOP_PARAMS_top :=
# the 64 KiB reassembly buffer, which a stopped fabric fills in a few frames
COV_TOP_PARAMS_top_usr64k := -GUSR_CELLS=1024

COV_TOP_TESTS_top := test-top-backpressure test-top-delimiter test-top-minburst test-top-mapcap \
	test-top-port_reset_ds test-top-port_reset_us test-top-port_reset_cpu_out test-top-port_reset_apb \
	test-top-pad_bytes test-top-last_lane test-top-lob_disable \
	test-ctl-shadow test-ctl-crypt test-ctl-alarm_bits test-ctl-quiet_meet test-ctl-ds_enable
COV_TOP_TESTS_top += test-top-cap_classes test-top-usa_mismatch
# bursts that never came, closed early or overflowing reach the recovery paths
# of the deframer's walk
COV_TOP_TESTS_top += test-top-missing test-top-closes test-top-overflow
COV_TOP_TESTS_top_usr64k := test-ctl-alarms

COV_CHECK_test-ctl-crypt := $(PYTHON) $(CW_ROOT)/dv/top/check_keystream.py keys.txt --min-ds 1000 --min-us 100
COV_CHECK_test-ctl-ds_enable := $(PYTHON) $(CW_ROOT)/dv/top/check_keystream.py keys.txt --min-ds 1000

# every top-level run, and the build and +TEST name of a run
COV_TOP_RUNS = $(foreach build,$(COV_TOP_BUILDS),$(COV_TOP_TESTS_$(build)))
cov_top_build = $(firstword $(foreach build,$(COV_TOP_BUILDS),$(if $(filter $(1),$(COV_TOP_TESTS_$(build))),$(build))))
cov_top_test = $(strip $(if $(filter test-top-%,$(1)),$(or $(TOP_TEST_$(1:test-top-%=%)),$(1:test-top-%=%)), \
	$(if $(filter test-ctl-%,$(1)),ctl_$(1:test-ctl-%=%), \
	$(if $(filter test-act-%,$(1)),act_$(1:test-act-%=%), \
	$(if $(filter test-review-%,$(1)),review_$(1:test-review-%=%),$(error no top-level test for $(1)))))))

COV_TOP_F := $(CW_ROOT)/dv/top/tb.f -F $(CW_ROOT)/rtl/top/olt.f
COV_TOP_SOURCES := $(wildcard $(CW_ROOT)/dv/top/*.sv $(CW_ROOT)/dv/top/tests/*.svh $(CW_ROOT)/dv/common/*.sv*)
$(foreach build,$(COV_TOP_BUILDS),$(eval $(call cov_build,$(build),tb_top,$(COV_TOP_F),$(COV_TOP_PARAMS_$(build))))\
	$(eval $(COV_BUILD)/$(build)/Vtb_top: $(COV_TOP_SOURCES)))
coverage-top-builds: $(foreach build,$(COV_TOP_BUILDS),$(COV_BUILD)/$(build)/Vtb_top)

.SECONDEXPANSION:
$(COV_BUILD)/dat/top/%.dat: $$(COV_BUILD)/$$(call cov_top_build,$$*)/Vtb_top
	@rm -rf $(COV_BUILD)/run/$* && mkdir -p $(COV_BUILD)/run/$* $(COV_BUILD)/dat/top
	@cd $(COV_BUILD)/run/$* && $(COV_TIMED) time.txt -- \
		$< +verilator+coverage+file+run.dat +verilator+seed+$(COV_SEED) +verilator+rand+reset+2 \
		+TEST=$(call cov_top_test,$*) +DUMP=cw.txt +KEYS=keys.txt $(COV_ARGS_$*) > run.log 2>&1; status=$$?; \
		echo "coverage run $* ($(call cov_top_build,$*), test $(call cov_top_test,$*), seed $(COV_SEED)): $$(cat time.txt) (wall and CPU seconds), $$(grep -E '^[0-9]+ passed, [0-9]+ failed' run.log | tail -n 1)"; \
		if test $$status -eq 0 && grep -qE '^[0-9]+ passed, 0 failed' run.log && \
		  $(PYTHON) $(CW_ROOT)/dv/top/check_codewords.py cw.txt --min-ds 362 > check.log 2>&1 && \
		  { $(or $(COV_CHECK_$*),true); } >> check.log 2>&1; then \
		  test -s run.dat || { echo "coverage run $* wrote no data"; exit 1; }; \
		  mv run.dat $@; \
		elif grep -q '^$*,' $(CW_ROOT)/dv/known_failures.txt; then \
		  echo "coverage run $* failed, a known failure: its data is left out"; : > $@; \
		else \
		  grep -m 20 -E 'ERROR|FATAL|Error|error' run.log; tail -n 5 check.log 2>/dev/null; \
		  echo "coverage run $* failed"; exit 1; \
		fi

COV_TOP_DATS = $(patsubst %,$(COV_BUILD)/dat/top/%.dat,$(COV_TOP_RUNS))

# make test targets that make coverage runs in their place
COV_TESTS = $(COV_TOP_RUNS)

# Unit testbenches, with the runs of their make test targets that need no
# other build. The AES, shadow-bank and register runs of every unit
# (tb_aes, tb_dsq_shadow, tb_reg_all) and the decoder at P = 2 add no line,
# branch or cover point to the top-level and other unit runs, so they are
# left to make test.

$(eval $(call cov_build,bwa,tb_bwa,$(CW_ROOT)/dv/bwa/tb_bwa.f,))
$(eval $(call cov_run,bwa,bwa,tb_bwa,,+verilator+seed+1,))
$(eval $(call cov_build,bwa_small,tb_bwa_small,$(CW_ROOT)/dv/bwa/tb_bwa.f,))
$(eval $(call cov_run,bwa_small,bwa_small,tb_bwa_small,,+verilator+seed+1,))

# The decoder's runs are defined beside its make test runs, in mk/dec.mk.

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
$(eval $(call cov_build,stat,tb_stat,$(CW_ROOT)/dv/reg/tb_stat.f,))
$(eval $(call cov_run,stat,stat,tb_stat,,+verilator+seed+1,))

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
coverage: $$(COV_TOP_DATS) $$(COV_DATS)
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
		--threshold $(COV_THRESHOLD) --summary $(COV_BUILD)/summary.txt --rst $(COV_BUILD)/summary.rst
	@cd $(CW_ROOT) && $(PYTHON) $(COV_DIR)/covers.py $(COV_BUILD)/merged.dat --root $(CW_ROOT) --waivers $(COV_DIR)/cover_waivers.txt \
		--summary $(COV_BUILD)/covers.txt --rst $(COV_BUILD)/covers.rst --runs $(COV_TOP_DATS) $(COV_DATS)
	@$(PYTHON) $(CW_ROOT)/dv/timed.py --table $(COV_BUILD)/times.txt --base $(COV_BUILD) \
		$(wildcard $(COV_BUILD)/*/time.txt $(COV_BUILD)/run/*/time.txt) && tail -n 1 $(COV_BUILD)/times.txt
