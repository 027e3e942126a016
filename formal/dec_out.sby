[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
timeout 600
# Cover traces are written only as witness files, because the VCD of a
# deep trace takes longer than the search.
cover: vcd off

[engines]
smtbmc yices

[script]
prove: read_slang --top cw_dec_out_formal -I . cw_dec_out_formal.sv cw_dec_out.v cw_dec_check.v cw_dec_ram_free.sv cw_fifo.v
cover: read_slang --top cw_dec_out_formal -I . -G STEERED=1 cw_dec_out_formal.sv cw_dec_out.v cw_dec_check.v cw_dec_ram_free.sv cw_fifo.v
# Only the control of the emitter is proved. The decision and channel RAMs
# read free data, so the bit counts and data words drop out of the model.
setundef -anyseq
prep -top cw_dec_out_formal
memory_map
# The start flop stays a word-level cell. As a gate-level flop with an initial
# value it is a Boolean in the SMT model, and writing a counterexample's
# witness file then stops with a solver error.
techmap w:start %ci1 %n
opt -fast

[files]
cw_dec_out_formal.sv
cw_dec_ram_free.sv
../rtl/dec/cw_dec_out.v
../rtl/dec/cw_dec_check.v
../rtl/common/cw_fifo.v
../rtl/dec/cw_dec_params.vh
../rtl/dec/cw_dec_banks.vh
../rtl/dec/cw_dec_select.vh
../rtl/dec/cw_dec_sched.vh
../rtl/include/cw_params.vh
../rtl/include/cw_formats.vh
../rtl/include/cw_ldpc_table.vh
