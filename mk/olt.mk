# top level: every shipped build is linted and elaborated, plus a smoke run

OLT_F := rtl/top/olt.f
LINT_TOPS += cw_olt:$(OLT_F)
LINT_TOPS += cw_olt:$(OLT_F):DEC_P=2
LINT_TOPS += cw_olt:$(OLT_F):DEC_P=4
LINT_TOPS += cw_olt:$(OLT_F):ONU_COUNT=16
LINT_TOPS += cw_olt:$(OLT_F):ONU_COUNT=256
LINT_TOPS += cw_olt:$(OLT_F):ALLOC_COUNT=128
LINT_TOPS += cw_olt:$(OLT_F):ALLOC_COUNT=2048
LINT_TOPS += cw_olt:$(OLT_F):DEC_P=2,DSQ_CELLS=1024,USR_CELLS=1024

UNIT_TESTS += test-smoke

.PHONY: test-smoke
test-smoke:
	@mkdir -p $(BUILD)/smoke
	cd $(BUILD)/smoke && $(SIM) $(SIM_FLAGS) -F $(CW_ROOT)/dv/smoke/tb_smoke.f --top tb_smoke --seed 1 > sim.log 2>&1; status=$$?; tail -3 sim.log; exit $$status
