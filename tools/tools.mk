# Tool commands. Everything outside tools/ calls these variables.

# simulator: compile and run in one step, exits 1 on $error or a failed assertion
SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps

# simulator run from a random two-state initial state of the design under test
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# synthesis lint: refuses latches, combinational loops, undriven and multiply driven nets
ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches

# synthesis and equivalence, used by the layout flow
SYNTH := gatesyn
EQUIV := eqcheck

# every tool above must be on PATH
tools-check:
	@for tool in poppy gatesyn; do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "tools present"
.PHONY: tools-check

# equivalence of a waived mutant with its RTL, from reset (dv/mutants/equiv.py)
MUTANT_EQUIV := $(CW_ROOT)/tools/mutant_equiv.sh
