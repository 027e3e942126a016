# Unit synthesis for timing, called from mk/synth.mk

# $(call SYNTH_RUN,top,file list,output folder,top parameters,modules kept apart,,more boxes)
SYNTH_RUN = gatesyn $(CW_ROOT)/tools/synth.tcl top=$(1) filelist=$(2) out=$(3) \
	sdc=$(SYN_SDC) "libs=$(SYN_LIBS)" "lefs=$(SYN_LEFS)" "dont_use=$(SYN_DONT_USE)" "params=$(4)" \
	"blackboxes=$(SYN_BLACKBOXES) $(7)" "keep=$(5)" goal=$(SYN_GOAL) threads=$(SYN_THREADS)

SYNTH_VERSION = gatesyn --version

# $(call STA_RUN,top,netlists,output folder): times a stitched netlist as one
# design, ideal clock, against the unit constraints
STA_RUN = STA_LIBS="$(SYN_LIBS)" STA_SDC=$(SYN_SDC) STA_TOP=$(1) STA_NETLISTS="$(2)" STA_OUT=$(3) \
	sta -no_init -exit $(CW_ROOT)/tools/sta_olt.tcl
