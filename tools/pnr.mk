# Layout steps, called from mk/pnr.mk

# the router that runs the stock flow's OpenROAD scripts
PNR_ROUTER := /usr/local/bin/laypnr

# $(call PNR_SYNTH_RUN,top,file list,top parameters,output folder,keep unread macros)
# Library cells of the macros stand in for the behavioral models of the same
# name, so the macro Liberty files come last (the first sets the time unit).
PNR_SYNTH_RUN = gatesyn --top $(1) -F $(2) $(addprefix -G,$(3)) \
	$(addprefix --lib ,$(PNR_SYNTH_LIBS) $(PNR_MACRO_LIBS)) \
	$(addprefix --dont-use ,$(PNR_DONT_USE)) --sdc $(PNR_SDC) --same-polarity --reset rst_n $(if $(5),--keep-macros) \
	--threads $(PNR_THREADS) $(if $(PNR_STAGES),--stages $(4)/stages) --stat $(4)/cells.rpt -o $(4)/$(1).v

# the inner stages guide the equivalence check; the whole block goes without
PNR_STAGES ?= yes

# $(call PNR_REF_RUN,top,file list,top parameters,output file)
PNR_REF_RUN = gatesyn ref --top $(1) -F $(2) $(addprefix -G,$(3)) \
	$(addprefix --lib ,$(PNR_SYNTH_LIBS) $(PNR_MACRO_LIBS)) --ignore-assertions \
	--findings $(4).findings -o $(4)

# $(call PNR_EQUIV_RUN,top,folder,stages folder)
# The checker takes its inputs one folder below the real folder it runs in.
PNR_EQUIV_RUN = $(CW_ROOT)/tools/pnr_equiv.sh $(1) $(2) $(3) "$(PNR_SYNTH_LIBS) $(PNR_MACRO_LIBS)"

# $(call PNR_GATE_SIM,file lists,top,folder,extra arguments)
# The kit's cell models run without their timing, from X. The netlist is
# simulated on PNR_GATE_THREADS threads.
PNR_GATE_THREADS ?= 3
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_GATE_SIM = cd $(3) && poppy sim --timescale 1ns/1ps -nospecify --threads $(PNR_GATE_THREADS) $(addprefix -F ,$(1)) $(PNR_CELL_MODELS) --top $(2) $(4)

PNR_TOOL_VERSIONS = gatesyn --version; laypnr -version; eqcheck --version
