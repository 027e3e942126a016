[tasks]
check
cover

[options]
check: mode bmc
cover: mode cover
depth 18
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top cw_usd_rsm_formal -I . cw_usd_rsm_formal.sv cw_usd_rsm.v cw_ram_1r1w.v
prep -top cw_usd_rsm_formal
# Bit-blast before the solver: the word-level model of this unit ran more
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
