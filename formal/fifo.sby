[tasks]
flop
ram

[options]
mode prove
depth 12
timeout 600

[engines]
flop: abc pdr
ram: abc pdr

[script]
flop: read_slang --top cw_fifo_formal -G RAM=0 -G DEPTH=3 cw_fifo_formal.sv cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
ram: read_slang --top cw_fifo_formal -G RAM=1 -G DEPTH=4 cw_fifo_formal.sv cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
prep -top cw_fifo_formal

[files]
cw_fifo_formal.sv
../rtl/common/cw_fifo.v
../rtl/common/cw_fifo_ram.v
../rtl/common/cw_ram_1r1w.v
