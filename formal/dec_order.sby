[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top cw_dec_in_formal -I . cw_dec_in_formal.sv cw_dec_in.v cw_dec_ram.v cw_ram_1r1w.v fakeram7_128x64.v fakeram7_256x256.v fakeram7_256x32.v fakeram_512x8.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v
prep -top cw_dec_in_formal

[files]
cw_dec_in_formal.sv
../rtl/dec/cw_dec_in.v
../rtl/dec/cw_dec_ram.v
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
../rtl/dec/cw_dec_sched.vh
../rtl/include/cw_params.vh
../rtl/include/cw_formats.vh
../rtl/include/cw_ldpc_table.vh
