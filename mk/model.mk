# Murphi models, run by make model outside CI

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_BUILD := $(BUILD)/model
MODEL_SRC := model/reassembly.m

MODEL_TARGETS += model-reassembly model-reassembly-drain model-reassembly-loss
MODEL_TARGETS += model-reassembly-bypass model-reassembly-loss-forward

.PHONY: model model-tool $(MODEL_TARGETS) model-reassembly-wide

model:
	$(MAKE) --no-print-directory $(MODEL_TARGETS)

model-tool:
	@command -v $(RUMUR) > /dev/null || { echo "error: $(RUMUR) not found; install the Debian package rumur"; exit 1; }
	@command -v $(MODEL_CC) > /dev/null || { echo "error: C compiler $(MODEL_CC) not found"; exit 1; }

# $(call model_variant,NAME,SED SCRIPT,CHECKED LINE): write a sized copy of the
# model, fail unless the edit took, then build it
define model_variant
	mkdir -p $(MODEL_BUILD)
	sed $(2) $(MODEL_SRC) > $(MODEL_BUILD)/$(1).m
	grep -q $(3) $(MODEL_BUILD)/$(1).m
	$(RUMUR) --deadlock-detection stuck --pack-state off --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
endef

# $(call model_pass,NAME): the run must end with no error
define model_pass
	$(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; status=$$?; \
	  grep -A3 '^Status' $(MODEL_BUILD)/$(1).log; \
	  test $$status -eq 0 && grep -q 'No error found' $(MODEL_BUILD)/$(1).log
endef

# $(call model_fail,NAME,PATTERN): the run must fail on a message matching PATTERN
define model_fail
	! $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1
	grep -A3 '^Status' $(MODEL_BUILD)/$(1).log
	grep -E -q $(2) $(MODEL_BUILD)/$(1).log
endef

OWNERSHIP_OR_DATA := 'invariant "cell ownership" failed|frame sent as good but incomplete'
NO_LIVENESS = -e '/^liveness "drains"/,$$d'

# full size, safety only: the liveness proof does not finish here in five minutes
model-reassembly: model-tool
	$(call model_variant,reassembly,$(NO_LIVENESS),'^  BYPASS: 3;')
	$(call model_pass,reassembly)

# one frame per port ID, with the liveness property
model-reassembly-drain: model-tool
	$(call model_variant,reassembly_drain,-e 's/^  FRAMES: 2;/  FRAMES: 1;/','^  FRAMES: 1;')
	$(call model_pass,reassembly_drain)

# one port ID whose three-fragment frame can lose its middle fragment
model-reassembly-loss: model-tool
	$(call model_variant,reassembly_loss,-e 's/^  PORTS: 2;/  PORTS: 1;/' -e 's/^  FRAMES: 2;/  FRAMES: 1;/' -e 's/^  FRAGS: 2;/  FRAGS: 3;/','^  FRAGS: 3;')
	$(call model_pass,reassembly_loss)

# two write-back registers must miss the write landing in the read cycle
model-reassembly-bypass: model-tool
	$(call model_variant,reassembly_bypass2,$(NO_LIVENESS) -e 's/^  BYPASS: 3;/  BYPASS: 2;/','^  BYPASS: 2;')
	$(call model_fail,reassembly_bypass2,$(OWNERSHIP_OR_DATA))
	@echo "stale read found with two write-back registers, as expected"

# without the allocation count forward the lost fragment must go unnoticed
model-reassembly-loss-forward: model-tool
	$(call model_variant,reassembly_noforward,-e 's/^  PORTS: 2;/  PORTS: 1;/' -e 's/^  FRAMES: 2;/  FRAMES: 1;/' -e 's/^  FRAGS: 2;/  FRAGS: 3;/' -e 's/^  LOSS_FORWARD: true;/  LOSS_FORWARD: false;/','^  LOSS_FORWARD: false;')
	$(call model_fail,reassembly_noforward,'frame sent as good but incomplete')
	@echo "stale allocation count found without the forward, as expected"

# message protocol of the message engine
MSG_MODEL_SRC := model/msg.m
MODEL_TARGETS += model-msg model-msg-late model-msg-pair model-msg-zero model-msg-noflag
.PHONY: model-msg model-msg-late model-msg-pair model-msg-zero model-msg-noflag

# $(call msg_variant,NAME,SED SCRIPT,CHECKED LINE)
define msg_variant
	mkdir -p $(MODEL_BUILD)
	sed $(2) $(MSG_MODEL_SRC) > $(MODEL_BUILD)/$(1).m
	grep -q $(3) $(MODEL_BUILD)/$(1).m
	$(RUMUR) --threads 2 --deadlock-detection stuck --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
endef

MSG_ONE := -e 's/^  ONUS: 2;/  ONUS: 1;/'
MSG_LATE := -e 's/^  EARLY_TIMEOUT: true;/  EARLY_TIMEOUT: false;/'

# one ONU with every feature, time-outs at any moment
model-msg: model-tool
	$(call msg_variant,msg_one,$(MSG_ONE),'^  ONUS: 1;')
	$(call model_pass,msg_one)

# time-outs above the round trip: a message fails only after a loss or a restart
model-msg-late: model-tool
	$(call msg_variant,msg_late,$(MSG_ONE) $(MSG_LATE),'^  EARLY_TIMEOUT: false;')
	$(call model_pass,msg_late)

# two ONUs sharing a pool of three slots, fewer messages and one loss
model-msg-pair: model-tool
	$(call msg_variant,msg_pair,-e 's/^  MSGS: 3;/  MSGS: 2;/' -e 's/^  LOSSES: 4;/  LOSSES: 1;/' -e 's/^  RESTARTS: 1;/  RESTARTS: 0;/','^  RESTARTS: 0;')
	$(call model_pass,msg_pair)

# an ONU reset that sets the sequence number back to 0 must be caught
model-msg-zero: model-tool
	$(call msg_variant,msg_zero,$(MSG_ONE) -e 's/^  RESET_TO_ZERO: false;/  RESET_TO_ZERO: true;/','^  RESET_TO_ZERO: true;')
	$(call model_fail,msg_zero,'message acknowledged but never delivered')
	@echo "false acknowledgment found with the sequence set back to 0, as expected"

# without the restart flag a fresh ONU never takes a message
model-msg-noflag: model-tool
	$(call msg_variant,msg_noflag,$(MSG_ONE) $(MSG_LATE) -e 's/^  RESTART_FLAG: true;/  RESTART_FLAG: false;/','^  RESTART_FLAG: false;')
	$(call model_fail,msg_noflag,'no failure without a loss')
	@echo "failure without a loss found without the restart flag, as expected"
