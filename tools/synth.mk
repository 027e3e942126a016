# Unit synthesis for timing, called from mk/synth.mk

# $(call SYNTH_RUN,top,file list,output folder,top parameters,modules kept apart,,more boxes)
SYNTH_RUN = gatesyn $(CW_ROOT)/tools/synth.tcl top=$(1) filelist=$(2) out=$(3) \
	sdc=$(SYN_SDC) "libs=$(SYN_LIBS)" "lefs=$(SYN_LEFS)" "dont_use=$(SYN_DONT_USE)" "params=$(4)" \
	"blackboxes=$(SYN_BLACKBOXES) $(7)" "keep=$(5)" goal=$(SYN_GOAL) threads=$(SYN_THREADS)

SYNTH_VERSION = gatesyn --version
