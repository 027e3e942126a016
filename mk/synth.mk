# Unit synthesis and timing at the slow corner, outside make test and CI

include tools/synth.mk

SYN_BUILD := $(BUILD)/syn
SYN_UNITS := $(CW_ROOT)/syn/units.txt
SYN_SDC := $(CW_ROOT)/syn/constraints.sdc
SYN_THREADS ?= 2

# balanced spends spare time on area; speed shows how much time the logic
# could leave (SYN_GOAL=speed SYN_BUILD=build/syn/speed)
SYN_GOAL ?= balanced

# where the file lists are read, so that a run can take an exported commit
SYN_SRC ?= $(CW_ROOT)

# ASAP7 slow corner, RVT cells as the platform configures them by default
SYN_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR = $(SYN_PLATFORM)/lib/NLDM
SYN_LIBS = $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_LEFS = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
	$(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# the platform's own list of cells that layout must not use
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM wrappers stay boxes; the SDC times their pins
SYN_BLACKBOXES := cw_ram_sp cw_ram_1r1w

SYN_RUNS := $(shell sed -e 's/\#.*//' $(SYN_UNITS) | awk 'NF {print $$1}')
syn_field = $(shell sed -e 's/\#.*//' $(SYN_UNITS) | awk '$$1 == "$(1)" {print $$$(2)}')
syn_params = $(shell sed -e 's/\#.*//' $(SYN_UNITS) | awk '$$1 == "$(1)" {for (i = 5; i <= NF; i++) print $$i}')
syn_runs_of = $(shell sed -e 's/\#.*//' $(SYN_UNITS) | awk '$$1 == "$(1)" || $$2 == "$(1)" {print $$1}')

.PHONY: synth-unit synth-units synth-check-platform synth-force synth

synth-check-platform:
	@mkdir -p $(SYN_BUILD)
	@$(SYNTH_VERSION) > $(SYN_BUILD)/version.txt 2>&1 || { echo "synthesis tool not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for file in $(SYN_LIBS) $(SYN_LEFS); do test -f $$file || { echo "missing: $$file"; exit 1; }; done

# one run by name, or every run of a unit (UNIT=dec runs dec_p8 and dec_p2)
synth-unit: synth-check-platform
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<run or unit>"; exit 1; }
	@test -n "$(call syn_runs_of,$(UNIT))" || { echo "no synthesis run named $(UNIT) in syn/units.txt"; exit 1; }
	@$(MAKE) --no-print-directory $(addprefix $(SYN_BUILD)/,$(addsuffix /summary.txt,$(call syn_runs_of,$(UNIT))))
	@$(MAKE) --no-print-directory SYN_TABLE_RUNS="$(call syn_runs_of,$(UNIT))" synth-table

synth-units: synth-check-platform
	@$(MAKE) --no-print-directory $(addprefix $(SYN_BUILD)/,$(addsuffix /summary.txt,$(SYN_RUNS)))
	@$(MAKE) --no-print-directory SYN_TABLE_RUNS="$(SYN_RUNS)" synth-table

# every run is redone when asked for, because other units' RTL moves under it
$(SYN_BUILD)/%/summary.txt: synth-force
	@rm -rf $(SYN_BUILD)/$*
	@mkdir -p $(SYN_BUILD)/$*
	@echo "synthesis: $* ($(call syn_field,$*,3) $(call syn_params,$*))"
	@$(call SYNTH_RUN,$(call syn_field,$*,3),$(SYN_SRC)/$(call syn_field,$*,4),$(SYN_BUILD)/$*,$(call syn_params,$*)) \
		> $(SYN_BUILD)/$*/synth.log 2>&1 || { tail -20 $(SYN_BUILD)/$*/synth.log; exit 1; }
	@test -s $@ || { echo "synthesis of $* wrote no summary"; exit 1; }

synth-force:

# results as one line a run: cells, registers, slack by the layout estimate,
# slack with ideal clock and wires by fan-out, worst RAM pin slack, then the
# three tightest paths as slack, start, end and logic depth
.PHONY: synth-table
synth-table:
	@rm -f $(SYN_BUILD)/table.txt
	@for run in $(SYN_TABLE_RUNS); do \
		file=$(SYN_BUILD)/$$run/summary.txt; \
		test -s $$file || { echo "no results for $$run"; exit 1; }; \
		awk -v run=$$run '$$1 == "path" {paths = paths sprintf("\n    %6s ps  %s -> %s  (depth %s)", $$2, $$3, $$4, $$5); next} \
			{value[$$1] = $$2} \
			END {printf "%-10s cells %7s  registers %6s  slack %5s ps (ideal clock %5s)  RAM pins %s%s\n", run, value["cells"], value["registers"], value["slack_estimate"], value["slack_ideal"], ("ram_slack" in value) ? value["ram_slack"] " ps" : "none", paths}' $$file >> $(SYN_BUILD)/table.txt || exit 1; \
	done
	@cat $(SYN_BUILD)/table.txt

# Whole block at the default size, or with SYN_OLT_PARAMS (for example
# DEC_P=2), built as a chip team builds it: each unit instantiated in cw_olt
# is synthesized alone, with the parameters of its instance and the port
# budgets of the constraints, and the top's own logic (the registers between
# the units) with the units as boxes. OpenSTA then times the stitched netlist
# as one design, with every path that crosses a unit border. RAM bits come
# from the elaborated RTL, as WIDTH x DEPTH of every RAM wrapper below each
# unit. At DEC_P=8 the decoder's run takes the most time (4.5 GB), and the
# stitched timing the most memory (about 12 GB).
SYN_OLT_PARAMS ?=
SYN_OLT_UNITS = $(sort $(shell sed -n -E 's/^  (cw_[a-z0-9_]+) ([^ a-z]|u_).*/\1/p' $(SYN_SRC)/rtl/top/cw_olt.v))
# shared modules at the top (reset synchronizer, skid buffers) stay in the
# top's own run
SYN_OLT_BLOCKS = $(filter-out cw_rst_sync cw_skid,$(SYN_OLT_UNITS))
empty :=
space := $(empty) $(empty)
SYN_OLT_DIR = $(SYN_BUILD)/olt
VERILATOR ?= verilator

synth: synth-check-platform
	@test -n "$(SYN_OLT_BLOCKS)" || { echo "no unit instances found in rtl/top/cw_olt.v"; exit 1; }
	@rm -rf $(SYN_OLT_DIR)
	@mkdir -p $(SYN_OLT_DIR)
	@echo "synthesis: cw_olt ($(if $(SYN_OLT_PARAMS),$(SYN_OLT_PARAMS),default size)), each unit alone: $(SYN_OLT_BLOCKS)"
	@$(VERILATOR) --json-only -Wno-fatal -Wno-lint -Wno-style -I$(SYN_SRC)/rtl/include -F $(SYN_SRC)/rtl/top/olt.f \
		--top-module cw_olt $(addprefix -G,$(SYN_OLT_PARAMS)) --Mdir $(SYN_OLT_DIR)/tree > $(SYN_OLT_DIR)/tree.log 2>&1 \
		|| { tail -20 $(SYN_OLT_DIR)/tree.log; exit 1; }
	@$(PYTHON) $(CW_ROOT)/syn/ram_bits.py $(SYN_OLT_DIR)/tree cw_olt > $(SYN_OLT_DIR)/ram_bits.txt
	@$(PYTHON) $(CW_ROOT)/syn/olt_units.py $(SYN_OLT_DIR)/tree cw_olt $(SYN_OLT_BLOCKS) > $(SYN_OLT_DIR)/instances.txt
	@start=$$(date +%s); \
		while read module instance params; do \
			echo "synthesis: $$instance ($$module $$params)"; \
			mkdir -p $(SYN_OLT_DIR)/$$instance; \
			$(call SYNTH_RUN,$$module,$(SYN_SRC)/rtl/top/olt.f,$(SYN_OLT_DIR)/$$instance,$$params) \
				> $(SYN_OLT_DIR)/$$instance/synth.log 2>&1 || { tail -20 $(SYN_OLT_DIR)/$$instance/synth.log; exit 1; }; \
		done < $(SYN_OLT_DIR)/instances.txt; \
		echo "synthesis: top (cw_olt, units as boxes)"; \
		mkdir -p $(SYN_OLT_DIR)/top; \
		$(call SYNTH_RUN,cw_olt,$(SYN_SRC)/rtl/top/olt.f,$(SYN_OLT_DIR)/top,$(SYN_OLT_PARAMS),,,$(SYN_OLT_BLOCKS)) \
			> $(SYN_OLT_DIR)/top/synth.log 2>&1 || { tail -20 $(SYN_OLT_DIR)/top/synth.log; exit 1; }; \
		echo "timing: the stitched netlist"; \
		sed -E 's/^(  )($(subst $(space),|,$(SYN_OLT_BLOCKS)))__[0-9a-f]+ /\1\2 /' $(SYN_OLT_DIR)/top/cw_olt.v > $(SYN_OLT_DIR)/top.v; \
		netlists="$(SYN_OLT_DIR)/top.v $$(awk '{printf "$(SYN_OLT_DIR)/%s/%s.v ", $$2, $$1}' $(SYN_OLT_DIR)/instances.txt)"; \
		$(call STA_RUN,cw_olt,$$netlists,$(SYN_OLT_DIR)) > $(SYN_OLT_DIR)/sta.log 2>&1 \
			|| { tail -20 $(SYN_OLT_DIR)/sta.log; exit 1; }; \
		echo "seconds $$(( $$(date +%s) - start ))" > $(SYN_OLT_DIR)/seconds.txt
	@test -s $(SYN_OLT_DIR)/sta_summary.txt || { echo "the stitched timing wrote no summary"; tail -20 $(SYN_OLT_DIR)/sta.log; exit 1; }
	@$(PYTHON) $(CW_ROOT)/syn/olt_timing.py $(SYN_OLT_DIR) $(SYN_OLT_DIR)/top/summary.txt \
		$$(awk '{printf "$(SYN_OLT_DIR)/%s/summary.txt ", $$2}' $(SYN_OLT_DIR)/instances.txt) > $(SYN_OLT_DIR)/summary.txt
	@cat $(SYN_OLT_DIR)/seconds.txt >> $(SYN_OLT_DIR)/summary.txt
	@awk '$$1 == "path" {paths = paths sprintf("\n    %6s ps  %s -> %s  (depth %s)", $$2, $$3, $$4, $$5); next} \
		{value[$$1] = $$2; if ($$1 == "crossing") crossing = sprintf("\n    worst path across a unit border: %s ps  %s -> %s  (depth %s)", $$2, $$3, $$4, $$5)} \
		END {printf "cw_olt (%s): cells %s  registers %s  slack %s ps by the estimate (%s)  ideal clock %s ps (%s; stitched netlist %s ps)  RAM pins %s  %s s%s%s\n", \
			"$(if $(SYN_OLT_PARAMS),$(SYN_OLT_PARAMS),default size)", value["cells"], value["registers"], \
			value["slack_estimate"], value["slack_estimate_run"], value["slack_ideal"], value["slack_ideal_run"], \
			value["slack_stitched"], ("ram_slack" in value) ? value["ram_slack"] " ps" : "none", \
			value["seconds"], crossing, paths}' $(SYN_OLT_DIR)/summary.txt > $(SYN_OLT_DIR)/table.txt
	@printf "%-14s %10s %10s %12s %5s %9s %9s\n" unit cells registers "RAM bits" RAMs "estimate" "ideal" >> $(SYN_OLT_DIR)/table.txt
	@awk 'FNR == 1 {file++} file == 1 {bits[$$2] = $$3; rams[$$2] = $$4; next} \
		file == 2 {module[$$2] = $$1; next} \
		FNR == 1 {split(FILENAME, parts, "/"); inst = parts[length(parts) - 1]} \
		{value[inst, $$1] = $$2} \
		END {for (i in module) {m = module[i]; \
			printf "%-14s %10s %10s %12s %5s %9s %9s\n", m, value[i, "cells"], value[i, "registers"], bits[m], \
				value[i, "ram_boxes"], value[i, "slack_estimate"], value[i, "slack_ideal"] | "sort"}}' \
		$(SYN_OLT_DIR)/ram_bits.txt $(SYN_OLT_DIR)/instances.txt \
		$$(awk '{printf "$(SYN_OLT_DIR)/%s/summary.txt ", $$2}' $(SYN_OLT_DIR)/instances.txt) >> $(SYN_OLT_DIR)/table.txt
	@awk '{value[$$1] = $$2} END {printf "%-14s %10s %10s %12s %5s %9s %9s\n", "top", value["cells"], value["registers"], 0, \
		value["ram_boxes"], value["slack_estimate"], value["slack_ideal"]}' $(SYN_OLT_DIR)/top/summary.txt >> $(SYN_OLT_DIR)/table.txt
	@cat $(SYN_OLT_DIR)/table.txt
