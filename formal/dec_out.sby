[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 240

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top cw_dec_out_formal -I . --keep-hierarchy cw_dec_out_formal.sv cw_dec_out.v cw_dec_check.v cw_dec_ram.v cw_fifo.v cw_ram_1r1w.v fakeram7_128x64.v fakeram7_256x256.v fakeram7_256x32.v fakeram_512x8.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v
hierarchy -top cw_dec_out_formal
# Only the control of the emitter is proved. The decision and channel RAMs
# become free outputs, so the bit counts and data words drop out of the model.
cutpoint t:cw_dec_ram*
hierarchy -top cw_dec_out_formal
prep -flatten -top cw_dec_out_formal
memory_map
techmap
opt -fast
setundef -anyseq

[files]
cw_dec_out_formal.sv
../rtl/dec/cw_dec_out.v
../rtl/dec/cw_dec_check.v
../rtl/dec/cw_dec_ram.v
../rtl/common/cw_fifo.v
../rtl/common/cw_ram_1r1w.v
../rtl/common/ram/fakeram7_128x64.v
../rtl/common/ram/fakeram7_256x256.v
../rtl/common/ram/fakeram7_256x32.v
../rtl/common/ram/fakeram_512x8.v
../rtl/common/ram/fakeregfile_128x64.v
../rtl/common/ram/fakeregfile_32x46.v
../rtl/common/ram/fakeregfile_64x64.v
../rtl/dec/cw_dec_params.vh
../rtl/dec/cw_dec_banks.vh
../rtl/dec/cw_dec_select.vh
../rtl/include/cw_params.vh
../rtl/include/cw_formats.vh
../rtl/include/cw_ldpc_table.vh
