# Top-level tests: the environment's self-test, then end-to-end runs on cw_olt
#
# Every run is a make target of its own, so that make test runs them side by
# side: test-top-<test> on TOP_SEED and test-top-<build>-<test> in the other
# builds. A test of the default build is added to TOP_TESTS. A test for
# another build gets a line in its build's list. The runs of the default
# build's tests on the seeds of TOP_MORE_SEEDS (test-top-s<seed>-<test>) are
# left to target-top-seeds. The simulator compiles each run itself, because
# runs from a random start cannot share a compile and the compile is a few
# seconds of each run.

TOP_BUILD := $(BUILD)/top
TOP_RTL := rtl/top/olt.f
TOP_SEED ?= 1
# seeds beside TOP_SEED on which target-top-seeds runs the tests of the default build
TOP_MORE_SEEDS ?= 2 3
TOP_TESTS := smoke traffic backpressure delimiter missing minburst guard uncorrectable reset \
	threshold hold itercap mapcap timeout closes closes_ranged overflow
TOP_DS_TARGETS := ds_random ds_rate
VERILATOR ?= verilator

# the traffic run also reads the encoder's counters at its end
TOP_TEST_traffic := enc_counters

# Builds beside the default (P = 2, 16 ONUs, 128 allocation IDs, 10 Gb/s)
TOP_P8 := -GDEC_P=8 +US_RATE=25
TOP_P4 := -GDEC_P=4
TOP_P8_TESTS := smoke traffic uncorrectable reset itercap closes overflow
TOP_P4_TESTS := smoke traffic itercap
TOP_ONU256 := -GONU_COUNT=256
TOP_ALLOC2048 := -GALLOC_COUNT=2048
TOP_DEFAULT_BUILD := -GONU_COUNT=128 -GALLOC_COUNT=1024 -GDEC_P=8 -GUSR_CELLS=65536

UNIT_TESTS += test-top-loop $(addprefix test-top-,$(TOP_TESTS)) \
	$(addprefix test-top-p8-,$(TOP_P8_TESTS)) $(addprefix test-top-p4-,$(TOP_P4_TESTS)) \
	test-top-onu256-traffic test-top-alloc2048-traffic \
	test-top-mixed-default test-top-onu256-mixed test-top-alloc2048-mixed test-top-backlog
UNIT_TESTS += test-top-usd-skip test-top-usd-move test-top-bwa test-top-classes test-top-classes-cap
# Resets in mid-transfer on each port, pad bytes at 25 Gb/s, a TC frame that
# ends 8 bytes after a whole frame, and an ONU disabled while lost
TOP_PORT_TESTS := port_reset_ds port_reset_us port_reset_cpu_in port_reset_cpu_out port_reset_apb \
	port_reset_rx port_reset_ser pad_bytes last_lane lob_disable
UNIT_TESTS += $(addprefix test-top-,$(TOP_PORT_TESTS))
UNIT_TESTS += test-top-bwa-fix
TOP_USA_TESTS := test-top-usa_chain test-top-p8-usa_chain test-top-usa_mismatch test-top-p8-usa_mismatch
UNIT_TESTS += $(TOP_USA_TESTS)
UNIT_TESTS += test-top-cap_classes
# Sixteen messages a TC frame, message slots behind bad burst headers, and
# both sides of the reassembly age limit
TOP_DIRECTED_TESTS := msg_frame bad_header age_sweep
UNIT_TESTS += $(addprefix test-top-,$(TOP_DIRECTED_TESTS))
# Allocator cases on the release build (P = 2, 64 KiB buffers, 128 ONUs,
# 1,024 allocation IDs): multi-burst fixed tables, polls without room, and a
# fixed table at the structure limit
TOP_RELEASE := -GONU_COUNT=128 -GALLOC_COUNT=1024 -GDEC_P=2 -GDSQ_CELLS=1024 -GUSR_CELLS=1024
TOP_RELEASE_BWA_TESTS := test-top-bwa-spread test-top-bwa-no-room test-top-bwa-cap-fixed
UNIT_TESTS += $(TOP_RELEASE_BWA_TESTS)

.PHONY: test-top test-top-ports target-top-seeds test-top-loop test-top-p8 test-top-p4 test-top-builds test-top-mixed \
	test-top-backlog test-top-usd-skip test-top-usd-move test-top-s2-usd-move test-top-s3-usd-move test-top-bwa test-top-classes test-top-classes-cap test-top-usa test-top-bwa-fix \
	test-top-cap_classes test-top-report_edge target-top-report-edge $(TOP_RELEASE_BWA_TESTS) \
	target-top-classes-cap target-top-ds target-top-ds-random target-top-ds-rate target-top-us \
	target-top-noise top-verilator

# A run is named apart from its test, so that builds of one test never share
# a log or a dump and make -j can run them side by side. Each run dumps its
# codewords, and the parity check of the dump is part of the test.
# Arguments: run name, test, simulator arguments, fewest downstream codewords,
# seed (TOP_SEED when empty).
define top_run
	@mkdir -p $(TOP_BUILD)
	@test -f $(TOP_RTL) || { echo "$(TOP_RTL) is missing: the top cannot be built"; exit 1; }
	@rm -f $(TOP_BUILD)/$(1)_cw.txt $(TOP_BUILD)/$(1)_flips.txt
	@echo "top run $(1) (test $(2)), seed $(or $(5),$(TOP_SEED))"
	@start=$$(date +%s); \
		$(SIM) $(SIM_FLAGS) -F dv/top/tb.f -F $(TOP_RTL) --top tb_top --seed $(or $(5),$(TOP_SEED)) \
		$(call SIM_RANDOM_INIT,$(or $(5),$(TOP_SEED)),cw_olt) +SEED=$(or $(5),$(TOP_SEED)) +TEST=$(2) +DUMP=$(TOP_BUILD)/$(1)_cw.txt \
		$(3) > $(TOP_BUILD)/$(1).log 2>&1; status=$$?; \
		echo "run $(1): $$(( $$(date +%s) - start )) s" >> $(TOP_BUILD)/$(1).log; \
		grep -E "^(downstream|upstream|line|decoder|map|grants|run [^ ]+):|passed, .* failed" $(TOP_BUILD)/$(1).log; \
		grep -qE "^[0-9]+ passed, 0 failed" $(TOP_BUILD)/$(1).log && test $$status -eq 0 || \
		{ grep -m 20 -E "ERROR|FATAL|error" $(TOP_BUILD)/$(1).log; exit 1; }
	@$(PYTHON) dv/top/check_codewords.py $(TOP_BUILD)/$(1)_cw.txt --min-ds $(if $(4),$(4),362)
endef

test-top-loop:
	@mkdir -p $(TOP_BUILD)
	@rm -f $(TOP_BUILD)/loop_cw.txt
	@$(PYTHON) dv/lib/hec_vectors.py $(TOP_BUILD)/hec.txt 2000 5
	@$(SIM) $(SIM_FLAGS) -F dv/top/loop.f --top tb_loop --seed $(TOP_SEED) \
		+DUMP=$(TOP_BUILD)/loop_cw.txt +HEC=$(TOP_BUILD)/hec.txt > $(TOP_BUILD)/loop.log 2>&1; status=$$?; \
		tail -n 4 $(TOP_BUILD)/loop.log; test $$status -eq 0
	@$(PYTHON) dv/top/check_codewords.py $(TOP_BUILD)/loop_cw.txt --min-ds 1800 --min-us 10

test-top-%:
	$(call top_run,$*,$(or $(TOP_TEST_$*),$*),)

# the default build's tests on the other seeds, run apart as test-top-s<seed>-<test>
define top_seed_rule
test-top-s$(1)-%:
	$$(call top_run,s$(1)_$$*,$$(or $$(TOP_TEST_$$*),$$*),,,$(1))
endef
$(foreach seed,$(TOP_MORE_SEEDS),$(eval $(call top_seed_rule,$(seed))))

test-top-p8-%:
	$(call top_run,p8_$*,$*,$(TOP_P8))

test-top-p4-%:
	$(call top_run,p4_$*,$*,$(TOP_P4))

test-top-onu256-%:
	$(call top_run,onu256_$*,$*,$(TOP_ONU256))

test-top-alloc2048-%:
	$(call top_run,alloc2048_$*,$*,$(TOP_ALLOC2048))

test-top: test-top-loop $(addprefix test-top-,$(TOP_TESTS))
test-top-ports: $(addprefix test-top-,$(TOP_PORT_TESTS))
target-top-seeds: $(foreach seed,$(TOP_MORE_SEEDS),$(addprefix test-top-s$(seed)-,$(TOP_TESTS))) \
	test-top-s2-usd-move test-top-s3-usd-move
test-top-p8: $(addprefix test-top-p8-,$(TOP_P8_TESTS))
test-top-p4: $(addprefix test-top-p4-,$(TOP_P4_TESTS))
test-top-builds: test-top-onu256-traffic test-top-alloc2048-traffic

# Classes other than fixed, in the default build and at the largest IDs
test-top-mixed: test-top-mixed-default test-top-onu256-mixed test-top-alloc2048-mixed

test-top-mixed-default:
	$(call top_run,mixed,mixed,)

# All four classes with changing reports, every dynamic grant against the
# grant model
test-top-classes:
	$(call top_run,classes,classes,+WATCHDOG=3000000)

# The same with the fixed structures 16 short of the cap, with the wait
# bound at the cap checked on every map, and on seeds 2 and 3 in the target
test-top-classes-cap:
	$(call top_run,classes_cap,classes_cap,+WATCHDOG=3000000)

target-top-classes-cap:
	$(call top_run,s2_classes_cap,classes_cap,+WATCHDOG=3000000,,2)
	$(call top_run,s3_classes_cap,classes_cap,+WATCHDOG=3000000,,3)

# Design review S5 on the small reassembly buffer of the layout build
test-top-backlog:
	$(call top_run,backlog,backlog,-GUSR_CELLS=1024)

# Design review R44: a cut burst of size-0 allocations ahead of 25 Gb/s bursts
test-top-usd-skip:
	$(call top_run,usd_skip,usd_skip,$(TOP_ALLOC2048) -GDEC_P=8 +WATCHDOG=1000000)

# Aligner: a burst on time after two windows closed early by the next
# window, and delimiters with MISMATCH and MISMATCH + 1 errors, at both rates
test-top-usa: $(TOP_USA_TESTS)

# An allocation ID moved to another ONU while its skipped records are counted.
# The race hangs on the decoder's latency, so target-top-seeds also runs it on
# seeds 2 and 3.
TOP_USD_MOVE := $(TOP_ALLOC2048) -GDEC_P=8 +WATCHDOG=2000000
test-top-usd-move:
	$(call top_run,usd_move,usd_move,$(TOP_USD_MOVE))

test-top-s2-usd-move:
	$(call top_run,s2_usd_move,usd_move,$(TOP_USD_MOVE),,2)

test-top-s3-usd-move:
	$(call top_run,s3_usd_move,usd_move,$(TOP_USD_MOVE),,3)

# A backlog drained once while reports and grants cross, at Teqd 3, by a
# 10 Gb/s and by a 25 Gb/s ONU
test-top-bwa:
	$(call top_run,bwa_drain,bwa_drain,)
	$(call top_run,bwa_drain_25g,bwa_drain,+US_RATE=25)

# The same drain across a change of Teqd from 1 to 3 and across a reset
test-top-bwa-fix:
	$(call top_run,bwa_teqd,bwa_teqd,+WATCHDOG=3000000)
	$(call top_run,bwa_reset_drain,bwa_reset_drain,+WATCHDOG=3000000)

test-top-bwa-spread:
	$(call top_run,bwa_spread,bwa_spread,$(TOP_RELEASE))

test-top-bwa-no-room:
	$(call top_run,bwa_no_room,bwa_no_room,$(TOP_RELEASE))

test-top-bwa-cap-fixed:
	$(call top_run,bwa_cap_fixed,bwa_cap_fixed,$(TOP_RELEASE))

# Cover points that need a run of their own: the run binds the cover file,
# which prints the count of each point at the end, and every point named
# must have been hit. Arguments: run name, points
define top_cover_check
	@for point in $(2); do \
		grep -aqE "^cover .*\.$$point: [1-9]" $(TOP_BUILD)/$(1).log || \
		{ echo "run $(1) did not hit cover point $$point"; exit 1; }; done
endef

# Non-assured and best-effort allocations deferred at the structure cap
test-top-cap_classes:
	$(call top_run,cap_classes,cap_classes,dv/checkers/cw_bwa_cover.sv)
	$(call top_cover_check,cap_classes,non_assured_deferred_at_cap best_effort_deferred_at_cap)

# Runs of reports from size-0 allocations moved across the map start. It
# takes about 460 s, so it is a target of its own, outside make test.
target-top-report-edge: test-top-report_edge

test-top-report_edge:
	$(call top_run,report_edge,report_edge,$(TOP_ALLOC2048) -GDEC_P=8 dv/checkers/cw_bwa_cover.sv)
	$(call top_cover_check,report_edge,report_before_map_start)

# Downstream targets run longer and are kept out of the unit's test
target-top-ds: target-top-ds-random target-top-ds-rate

target-top-ds-random:
	$(call top_run,ds_random,ds_random,$(TOP_DEFAULT_BUILD) +WATCHDOG=3000000)

target-top-ds-rate:
	$(call top_run,ds_rate,ds_rate,$(TOP_DEFAULT_BUILD) +WATCHDOG=3000000)

# Upstream target in the default build: 64 ONUs at 25 Gb/s, back to back
target-top-us:
	$(call top_run,us_target,us_target,$(TOP_DEFAULT_BUILD) +WATCHDOG=3000000 +FLIPS=$(TOP_BUILD)/us_target_flips.txt)
	@$(PYTHON) dv/top/check_decoder.py $(TOP_BUILD)/us_target.log $(TOP_BUILD)/us_target_cw.txt \
		$(TOP_BUILD)/us_target_flips.txt

# Upstream at the code's design error rates, hard and soft
target-top-noise:
	$(call top_run,hard_noise,hard_noise,)
	$(call top_run,soft_noise,soft_noise,)

# The testbench must also build under Verilator, which measures coverage
top-verilator:
	@mkdir -p $(TOP_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-WIDTH --timescale 1ns/1ps \
		-Mdir $(TOP_BUILD)/verilator -F dv/top/tb.f -F $(TOP_RTL) --top-module tb_top
