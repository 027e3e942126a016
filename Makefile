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

.PHONY: all check lint test elab mutants model formal clean

all: check

# what CI runs
check: lint test elab mutants formal coverage

test:
	$(PYTHON) dv/run_tests.py --known dv/known_failures.txt --logs $(BUILD)/test-logs $(UNIT_TESTS)

# The top list repeats the unit lists, because a common file named twice
# breaks the tools; the check keeps the two in step.
lint:
	$(PYTHON) dv/check_filelists.py rtl/top/olt.f $(filter-out rtl/top/%,$(wildcard rtl/*/*.f))
	$(PYTHON) dv/check_docs.py
	$(PYTHON) dv/check_review.py
	$(PYTHON) dv/run_lint.py $(LINT_TOPS)

elab:
	ELAB_CMD="$(ELAB) $(ELAB_FLAGS)" $(PYTHON) dv/run_elab.py $(ELAB_TOPS)

clean:
	rm -rf $(BUILD)
