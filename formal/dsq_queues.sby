[tasks]
check
cover

[options]
check: mode bmc
cover: mode cover
depth 24
timeout 600

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
read_slang --top cw_dsq_queues_formal -I . cw_dsq_queues_formal.sv cw_dsq.v cw_dsq_counter.v cw_dsq_cfg.v cw_dsq_freelist.v cw_dsq_ingress.v cw_dsq_engine.v cw_dsq_reader.v cw_ram_sp.v cw_ram_1r1w.v cw_fifo.v cw_fifo_ram.v fakeram7_128x64.v fakeram7_256x256.v fakeram7_256x32.v fakeram_512x8.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v
prep -flatten -top cw_dsq_queues_formal
# Bit-blast, so that the cell data, which no property reads, drops out.
memory_map
techmap
opt -fast
setundef -anyseq

[files]
cw_dsq_queues_formal.sv
../rtl/dsq/cw_dsq.v
../rtl/dsq/cw_dsq_counter.v
../rtl/dsq/cw_dsq_cfg.v
../rtl/dsq/cw_dsq_freelist.v
../rtl/dsq/cw_dsq_ingress.v
../rtl/dsq/cw_dsq_engine.v
../rtl/dsq/cw_dsq_reader.v
../rtl/dsq/cw_dsq_defs.vh
../rtl/common/cw_ram_sp.v
../rtl/common/cw_ram_1r1w.v
../rtl/common/cw_fifo.v
../rtl/common/cw_fifo_ram.v
../rtl/common/ram/fakeram7_128x64.v
../rtl/common/ram/fakeram7_256x256.v
../rtl/common/ram/fakeram7_256x32.v
../rtl/common/ram/fakeram_512x8.v
../rtl/common/ram/fakeregfile_128x64.v
../rtl/common/ram/fakeregfile_32x46.v
../rtl/common/ram/fakeregfile_64x64.v
../rtl/include/cw_params.vh
../rtl/include/cw_formats.vh
