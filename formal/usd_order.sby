[tasks]
check
cover
frame

[options]
check: mode bmc
cover: mode cover
frame: mode cover
check: depth 25
cover: depth 13
frame: depth 25
timeout 900
# Cover traces are written only as witness files, because the VCD of a
# deep trace takes longer than the search.
cover: vcd off
frame: vcd off

[engines]
check: abc bmc3
cover: smtbmc yices
frame: smtbmc yices

[script]
check: read_slang --top cw_usd_rsm_formal -I . cw_usd_rsm_formal.sv cw_usd_rsm.v cw_ram_1r1w.v
cover: read_slang --top cw_usd_rsm_formal -I . cw_usd_rsm_formal.sv cw_usd_rsm.v cw_ram_1r1w.v
frame: read_slang --top cw_usd_rsm_formal -I . -G WHOLE_FRAME=1 cw_usd_rsm_formal.sv cw_usd_rsm.v cw_ram_1r1w.v
prep -top cw_usd_rsm_formal
# Bit-blast before the solver: the word-level model of this unit runs more
# than four times slower.
memory_map
techmap
opt -fast
setundef -anyseq

[files]
cw_usd_rsm_formal.sv
../rtl/usd/cw_usd_rsm.v
../rtl/common/cw_ram_1r1w.v
../rtl/usd/cw_usd_defs.vh
../rtl/include/cw_params.vh
../rtl/include/cw_formats.vh
