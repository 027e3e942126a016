# Layout of each unit in the stock flow, outside make test and CI

include tools/pnr.mk

PNR_BUILD := $(BUILD)/pnr
PNR_HOME := $(CW_ROOT)/pnr
PNR_SDC := $(PNR_HOME)/constraints.sdc
PNR_THREADS ?= 3
PNR_CORES ?= 3

# The release build: decoder parallelism 2 and 64 KiB queue and reassembly
# buffers, at the default ONU, allocation and port counts.
PNR_OLT_PARAMS := DEC_P=2 DSQ_CELLS=1024 USR_CELLS=1024

# Units laid out whole, in the order make pnr runs them, each with its core
# utilization. The decoder (about 450,000 cells at P = 2) goes in as its input
# and output stages. The run names and their parameters are those of
# syn/units.txt, where bwa_a128 is a shorter allocator run at 128 allocation
# IDs.
PNR_UNITS := dsf_regs reg dsf_phy dsf_build dsf_pack msg rng stat usd_64k dsq_64k usa enc bwa aes \
	dec_p2_in dec_p2_out
PNR_UTILIZATION_DEFAULT := 40
PNR_UTILIZATION_dsq_64k := 30
PNR_UTILIZATION_usd_64k := 30
PNR_UTILIZATION_bwa := 30
PNR_UTILIZATION_dec_p2 := 30
PNR_UTILIZATION_dec_p2_out := 30
PNR_UTILIZATION_stat := 30
PNR_UTILIZATION_bwa_a128 := 30
pnr_utilization = $(if $(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION_DEFAULT))

# Synthesis drops the RAM macros of the allocator's dynamic burst list that
# hold bits 64 to 69, because no logic reads them. These runs keep every macro
# so that the equivalence check finds a partner for each one of the RTL.
PNR_KEEP_RAMS := bwa bwa_a128

# The decoder's output stage takes its 1,536 data bits (cw_data, dw_data)
# straight to RAM macros. Under the common input budget each of them must wait
# out the stage's own clock tree, and hold repair needs more buffers than the
# flow allows by default (see pnr/hold_repair.tcl).
PNR_HOLD_BUFFER_PERCENT_dec_p2_out := 50

PNR_MACROS := $(shell sed -n -e 's/^PNR_MACROS = //p' $(PNR_HOME)/config.mk)
PNR_SYNTH_LIBS = $(SYN_LIBS)
PNR_MACRO_LIBS = $(foreach macro,$(PNR_MACROS),$(SYN_PLATFORM)/lib/NLDM/$(macro).lib)
PNR_DONT_USE = $(SYN_DONT_USE)

pnr_results = $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_HOME)/config.mk \
	WORK_HOME=$(PNR_BUILD)/$(1)/flow OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	PNR_HOME=$(PNR_HOME) PNR_UNIT=$(1) PNR_HOLD_BUFFER_PERCENT=$(PNR_HOLD_BUFFER_PERCENT_$(1)) PNR_TOP=$(call syn_field,$(1),3) \
	PNR_NETLIST=$(PNR_BUILD)/$(1)/syn/$(call syn_field,$(1),3).v PNR_UTILIZATION=$(call pnr_utilization,$(1))

.PHONY: pnr pnr-unit pnr-force pnr-table pnr-olt-synth pnr-gate

pnr: synth-check-platform
	@$(MAKE) -k --no-print-directory $(addprefix $(PNR_BUILD)/,$(addsuffix /summary.txt,$(PNR_UNITS))); status=$$?; \
		$(MAKE) --no-print-directory PNR_TABLE_UNITS="$(PNR_UNITS)" pnr-table; exit $$status

pnr-unit: synth-check-platform
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<run of syn/units.txt>"; exit 1; }
	@test -n "$(call syn_field,$(UNIT),3)" || { echo "no run named $(UNIT) in syn/units.txt"; exit 1; }
	@$(MAKE) --no-print-directory $(PNR_BUILD)/$(UNIT)/summary.txt; status=$$?; \
		$(MAKE) --no-print-directory PNR_TABLE_UNITS="$(UNIT)" pnr-table; exit $$status

# Synthesis with the macros, the stock flow from the netlist on (its own
# synthesis is passed over by marking the netlist and SDC as up to date), the
# equivalence check of the routed netlist, and the report.
$(PNR_BUILD)/%/summary.txt: pnr-force
	@rm -rf $(PNR_BUILD)/$*
	@mkdir -p $(PNR_BUILD)/$*/syn $(call pnr_results,$*)
	@echo "layout: $* ($(call syn_field,$*,3) $(call syn_params,$*))"
	@start=$$(date +%s); \
		$(call PNR_SYNTH_RUN,$(call syn_field,$*,3),$(SYN_SRC)/$(call syn_field,$*,4),$(call syn_params,$*),$(PNR_BUILD)/$*/syn,$(filter $*,$(PNR_KEEP_RAMS))) \
		> $(PNR_BUILD)/$*/syn/synth.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/syn/synth.log; exit 1; }; \
		cp $(PNR_BUILD)/$*/syn/$(call syn_field,$*,3).v $(call pnr_results,$*)/1_2_yosys.v; \
		cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc; \
		$(call pnr_flow,$*) -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc finish \
		> $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }; \
		echo "$$(( $$(date +%s) - start ))" > $(PNR_BUILD)/$*/seconds.txt
	@echo "equivalence: $*"
	@mkdir -p $(PNR_BUILD)/$*/eq/in
	@$(call PNR_REF_RUN,$(call syn_field,$*,3),$(SYN_SRC)/$(call syn_field,$*,4),$(call syn_params,$*),$(PNR_BUILD)/$*/eq/in/ref.v) \
		> $(PNR_BUILD)/$*/ref.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/ref.log; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	@$(call PNR_EQUIV_RUN,$(call syn_field,$*,3),$(PNR_BUILD)/$*/eq,$(PNR_BUILD)/$*/syn/stages) \
		> $(PNR_BUILD)/$*/eq.log 2>&1; echo "$$?" > $(PNR_BUILD)/$*/eq/status.txt
	@$(call pnr_report,$*) > $(PNR_BUILD)/$*/report.log 2>&1 || { tail -5 $(PNR_BUILD)/$*/report.log; exit 1; }

# the summary line is written even when the unit misses, and the miss fails
pnr_report = PNR_UNIT=$(1) PNR_RESULTS=$(call pnr_results,$(1)) \
	PNR_LOGS=$(PNR_BUILD)/$(1)/flow/logs/asap7/$(1)/base PNR_REPORTS=$(PNR_BUILD)/$(1)/flow/reports/asap7/$(1)/base \
	PNR_WC_LIBS="$(PNR_SYNTH_LIBS) $(PNR_MACRO_LIBS)" PNR_BC_LIBS="$(subst _SS_,_FF_,$(PNR_SYNTH_LIBS)) $(PNR_MACRO_LIBS)" \
	PNR_SECONDS=$(PNR_BUILD)/$(1)/seconds.txt PNR_EQUIVALENCE=$(PNR_BUILD)/$(1)/eq/status.txt \
	PNR_SUMMARY=$(PNR_BUILD)/$(1)/summary.txt $(PNR_ROUTER) -exit -no_init $(PNR_HOME)/report.tcl

pnr-force:

pnr-table:
	@rm -f $(PNR_BUILD)/table.txt
	@for unit in $(PNR_TABLE_UNITS); do \
		test -s $(PNR_BUILD)/$$unit/summary.txt || { echo "no layout results for $$unit"; exit 1; }; \
		cat $(PNR_BUILD)/$$unit/summary.txt >> $(PNR_BUILD)/table.txt; \
	done
	@cat $(PNR_BUILD)/table.txt

# Whole block at the release size, synthesized with the macros and run from
# X in the simulator with the kit's cell models and our macro models.
PNR_OLT_DIR := $(PNR_BUILD)/olt

pnr-olt-synth: PNR_STAGES =
pnr-olt-synth: synth-check-platform
	@rm -rf $(PNR_OLT_DIR)
	@mkdir -p $(PNR_OLT_DIR)
	@echo "synthesis: cw_olt ($(PNR_OLT_PARAMS))"
	@start=$$(date +%s); \
		$(call PNR_SYNTH_RUN,cw_olt,$(SYN_SRC)/rtl/top/olt.f,$(PNR_OLT_PARAMS),$(PNR_OLT_DIR),) \
		> $(PNR_OLT_DIR)/synth.log 2>&1 || { tail -20 $(PNR_OLT_DIR)/synth.log; exit 1; }; \
		echo "synthesis took $$(( $$(date +%s) - start )) s" | tee $(PNR_OLT_DIR)/seconds.txt

pnr-gate:
	@test -s $(PNR_OLT_DIR)/cw_olt.v || { echo "no netlist: run make pnr-olt-synth first"; exit 1; }
	@rm -rf $(PNR_OLT_DIR)/gate
	@mkdir -p $(PNR_OLT_DIR)/gate
	@start=$$(date +%s); \
		$(call PNR_GATE_SIM,$(CW_ROOT)/dv/gate/tb_gate.f $(CW_ROOT)/rtl/common/ram/ram.f,tb_gate,$(PNR_OLT_DIR)/gate,$(PNR_OLT_DIR)/cw_olt.v --seed 1 +DUMP=$(PNR_OLT_DIR)/gate/cw.txt) \
		> $(PNR_OLT_DIR)/gate/sim.log 2>&1; status=$$?; \
		echo "run took $$(( $$(date +%s) - start )) s" >> $(PNR_OLT_DIR)/gate/sim.log; \
		grep -E "passed, .* failed|^(ready|configured|drained|control|serializer|downstream|upstream|decoder|line):|run took" $(PNR_OLT_DIR)/gate/sim.log; \
		grep -qE "^[0-9]+ passed, 0 failed" $(PNR_OLT_DIR)/gate/sim.log && test $$status -eq 0 || \
		{ grep -m 20 -E "ERROR|FATAL|Error" $(PNR_OLT_DIR)/gate/sim.log; exit 1; }
	@$(PYTHON) $(CW_ROOT)/dv/top/check_codewords.py $(PNR_OLT_DIR)/gate/cw.txt --min-ds 1000 --min-us 10
