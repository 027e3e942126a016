# Control-plane top-level tests: statistics, alarms, shadow commit,
# encryption, messages, activation and ranging

CTL_BUILD := $(BUILD)/ctl
CTL_SEED ?= 1
# seeds beside CTL_SEED on which target-ctl-seeds runs every control test
CTL_MORE_SEEDS ?= 2 3
CTL_TESTS := counters alarms shadow crypt messages reset alarm_bits
CTL_LONG := activation_small collide drift act25 act_mixed cpu_wait
ACT_TESTS := reassign lost_delay refused teqd rate25 disable_full
ACT_LONG := mixed pool lost_pool quiet_behind delay_late
# control tests that make test runs on CTL_SEED alone
CTL_ONCE := bcast_full ds_enable quiet_meet

UNIT_TESTS += $(addprefix test-ctl-,$(CTL_TESTS) $(CTL_ONCE)) $(addprefix test-act-,$(ACT_TESTS))

.PHONY: test-ctl target-ctl target-ctl-seeds target-ctl-activation

# Each run dumps its codewords and keystream blocks, and the parity check of
# the one and the AES check of the other are part of the test. Long tests
# stretch the cycle watchdog themselves.
# Arguments: run name, simulator arguments, check after the run, seed
# (CTL_SEED when empty), test (the run name when empty).
define ctl_run
	@mkdir -p $(CTL_BUILD)
	@rm -f $(CTL_BUILD)/$(1)_cw.txt $(CTL_BUILD)/$(1)_keys.txt
	@echo "control test $(or $(5),$(1)), seed $(or $(4),$(CTL_SEED))"
	@$(SIM) $(SIM_FLAGS) -F dv/top/tb.f -F $(TOP_RTL) --top tb_top --seed $(or $(4),$(CTL_SEED)) \
		$(call SIM_RANDOM_INIT,$(or $(4),$(CTL_SEED)),cw_olt) +SEED=$(or $(4),$(CTL_SEED)) +TEST=ctl_$(or $(5),$(1)) +DUMP=$(CTL_BUILD)/$(1)_cw.txt \
		+KEYS=$(CTL_BUILD)/$(1)_keys.txt $(2) > $(CTL_BUILD)/$(1).log 2>&1; status=$$?; \
		grep -E "^(downstream|upstream|line|crypt|activation|alarms|messages):|passed, .* failed" $(CTL_BUILD)/$(1).log; \
		grep -qE "^[0-9]+ passed, 0 failed" $(CTL_BUILD)/$(1).log && test $$status -eq 0 || \
		{ grep -m 20 -E "ERROR|FATAL|error" $(CTL_BUILD)/$(1).log; exit 1; }
	@$(PYTHON) dv/top/check_codewords.py $(CTL_BUILD)/$(1)_cw.txt --min-ds 362
	$(3)
endef

# Arguments of the simulator and the check after the run, by test
CTL_ARGS_alarms := -GUSR_CELLS=1024
CTL_CHECK_crypt = @$(PYTHON) dv/top/check_keystream.py $(CTL_BUILD)/$(1)_keys.txt --min-ds 1000 --min-us 100

test-ctl-crypt:
	$(call ctl_run,crypt,,$(call CTL_CHECK_crypt,crypt))

CTL_CHECK_ds_enable = @$(PYTHON) dv/top/check_keystream.py $(CTL_BUILD)/$(1)_keys.txt --min-ds 1000

test-ctl-ds_enable:
	$(call ctl_run,ds_enable,,$(call CTL_CHECK_ds_enable,ds_enable))

# a 64 KiB reassembly buffer, which a stopped fabric fills in a few frames
test-ctl-alarms:
	$(call ctl_run,alarms,$(CTL_ARGS_alarms))

test-ctl-%:
	$(call ctl_run,$*)

# every control test on the other seeds, run apart as test-ctl-s<seed>-<test>
define ctl_seed_rule
test-ctl-s$(1)-%:
	$$(call ctl_run,s$(1)_$$*,$$(CTL_ARGS_$$*),$$(call CTL_CHECK_$$*,s$(1)_$$*),$(1),$$*)
endef
$(foreach seed,$(CTL_MORE_SEEDS),$(eval $(call ctl_seed_rule,$(seed))))

test-ctl: $(addprefix test-ctl-,$(CTL_TESTS))
target-ctl-seeds: $(foreach seed,$(CTL_MORE_SEEDS),$(addprefix test-ctl-s$(seed)-,$(CTL_TESTS)))

# activation with a missed assign, lost and refused messages, a full pool,
# Teqd 3 and 25 Gb/s ONUs
define act_run
	@mkdir -p $(CTL_BUILD)
	@rm -f $(CTL_BUILD)/act_$(1)_cw.txt
	@echo "activation test $(1), seed $(CTL_SEED)"
	@$(SIM) $(SIM_FLAGS) -F dv/top/tb.f -F $(TOP_RTL) --top tb_top --seed $(CTL_SEED) $(2) \
		$(call SIM_RANDOM_INIT,$(CTL_SEED),cw_olt) +SEED=$(CTL_SEED) +TEST=act_$(1) +DUMP=$(CTL_BUILD)/act_$(1)_cw.txt \
		> $(CTL_BUILD)/act_$(1).log 2>&1; status=$$?; \
		grep -E "^(downstream|upstream|line|activation):|passed, .* failed" $(CTL_BUILD)/act_$(1).log; \
		grep -qE "^[0-9]+ passed, 0 failed" $(CTL_BUILD)/act_$(1).log && test $$status -eq 0 || \
		{ grep -m 20 -E "ERROR|FATAL|error" $(CTL_BUILD)/act_$(1).log; exit 1; }
	@$(PYTHON) dv/top/check_codewords.py $(CTL_BUILD)/act_$(1)_cw.txt --min-ds 362
endef

# CPU messages for IDs up to 48 need the 128-ONU build
test-act-pool:
	$(call act_run,pool,-GONU_COUNT=128)

test-act-%:
	$(call act_run,$*)

.PHONY: test-act
test-act: $(addprefix test-act-,$(ACT_TESTS))

# design review cases at the top level; the activation case takes about 40
# frames and runs outside the CI set
REVIEW_TESTS := key_timing report_distance
REVIEW_LONG := disable
UNIT_TESTS += $(addprefix test-review-,$(REVIEW_TESTS))

.PHONY: test-review target-review
test-review: $(addprefix test-review-,$(REVIEW_TESTS))
target-review: $(addprefix test-review-,$(REVIEW_LONG))

test-review-report_distance:
	$(call top_run,review_report_distance,review_report_distance,)

test-review-%:
	$(call ctl_run,review_$*)

# Activation runs take 50 to 100 frames each and stay out of the CI set
target-ctl: $(addprefix test-ctl-,$(CTL_LONG)) $(addprefix test-act-,$(ACT_LONG))

# Sixteen ONUs at their own distances, found and ranged by the block
target-ctl-activation:
	$(call ctl_run,activation)
