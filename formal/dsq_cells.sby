[options]
mode prove
depth 12
timeout 600

[engines]
abc pdr

[script]
read_slang --top cw_dsq_freelist_formal -G CELLS=4 cw_dsq_freelist_formal.sv cw_dsq_freelist.v cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
prep -top cw_dsq_freelist_formal

[files]
cw_dsq_freelist_formal.sv
../rtl/dsq/cw_dsq_freelist.v
../rtl/common/cw_fifo.v
../rtl/common/cw_fifo_ram.v
../rtl/common/cw_ram_1r1w.v
