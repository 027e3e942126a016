[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top cw_bwa_pick_formal -I . --keep-hierarchy cw_bwa_pick_formal.sv cw_bwa_compile.v cw_bwa_gather.v cw_bwa_len.v cw_bwa_min8.v cw_ram_1r1w.v fakeregfile_128x64.v fakeregfile_64x64.v fakeregfile_32x46.v
hierarchy -top cw_bwa_pick_formal
# The property is about the compiler's two state machines only, so the
# gather, the length pipeline and the placement RAM become free outputs.
cutpoint t:cw_bwa_gather* t:cw_bwa_len* t:cw_ram_1r1w*
hierarchy -top cw_bwa_pick_formal
prep -flatten -top cw_bwa_pick_formal
memory_map
opt -fast
setundef -anyseq

[files]
cw_bwa_pick_formal.sv
../rtl/bwa/cw_bwa_compile.v
../rtl/bwa/cw_bwa_gather.v
../rtl/bwa/cw_bwa_len.v
../rtl/bwa/cw_bwa_min8.v
../rtl/common/cw_ram_1r1w.v
../rtl/common/ram/fakeregfile_128x64.v
../rtl/common/ram/fakeregfile_64x64.v
../rtl/common/ram/fakeregfile_32x46.v
../rtl/bwa/cw_bwa_defs.vh
../rtl/include/cw_params.vh
