[options]
mode prove
depth 12
timeout 120

[engines]
smtbmc yices

[script]
read_slang --top cw_fifo_formal cw_fifo_formal.sv cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
chparam -set RAM 0 -set DEPTH 3 cw_fifo_formal
prep -top cw_fifo_formal

[files]
cw_fifo_formal.sv
../rtl/common/cw_fifo.v
../rtl/common/cw_fifo_ram.v
../rtl/common/cw_ram_1r1w.v
