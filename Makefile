# Clearwater-OLT build and test entry points

CW_ROOT := $(abspath .)
BUILD := $(CW_ROOT)/build
PYTHON ?= python3

include tools/tools.mk

# Each unit's fragment adds its test targets to UNIT_TESTS and its lint tops
# to LINT_TOPS (as top:filelist[:PARAM=VALUE,...]).
UNIT_TESTS :=
LINT_TOPS :=
ELAB_TOPS = $(LINT_TOPS)

include $(sort $(wildcard mk/*.mk))

.PHONY: all check check-times lint test elab mutants model formal clean

# CPU and wall seconds of each command of a check target, one line each
CHECK_TIMES := $(BUILD)/check-times
TIMED = $(PYTHON) $(CW_ROOT)/dv/timed.py --append --record $(CHECK_TIMES)/$@.txt --

all: check

# What CI runs. Coverage comes first, because its top-level builds and runs
# are the longest chain of jobs.
check: coverage lint test elab mutants formal

# Tests that make coverage runs are left out here, so that check runs each once.
test:
	$(PYTHON) dv/run_tests.py --known dv/known_failures.txt --logs $(BUILD)/test-logs $(filter-out $(COV_TESTS),$(UNIT_TESTS))

# The top list repeats the unit lists, because a common file named twice
# breaks the tools; the check keeps the two in step.
lint:
	@rm -f $(CHECK_TIMES)/$@.txt
	$(TIMED) $(PYTHON) dv/check_filelists.py rtl/top/olt.f $(filter-out rtl/top/%,$(wildcard rtl/*/*.f))
	$(TIMED) $(PYTHON) dv/check_docs.py
	$(TIMED) $(PYTHON) dv/check_review.py
	$(TIMED) $(PYTHON) dv/run_lint.py $(LINT_TOPS)

elab:
	@rm -f $(CHECK_TIMES)/$@.txt
	ELAB_CMD="$(ELAB) $(ELAB_FLAGS)" $(TIMED) $(PYTHON) dv/run_elab.py $(ELAB_TOPS)

# job times of the last make check, by group
check-times:
	@$(PYTHON) dv/timed.py --groups $(BUILD)/check-times.txt test=$(BUILD)/test-logs/times.txt \
		lint=$(CHECK_TIMES)/lint.txt elab=$(CHECK_TIMES)/elab.txt mutants=$(CHECK_TIMES)/mutants.txt \
		formal=$(CHECK_TIMES)/formal.txt coverage=$(BUILD)/coverage/times.txt

clean:
	rm -rf $(BUILD)
