+incdir+../include
cw_rst_sync.v
-F ram/ram.f
cw_ram_sp.v
cw_ram_1r1w.v
cw_fifo.v
cw_fifo_ram.v
cw_pipe.v
cw_skid.v
cw_hec_gen.v
cw_hec_check.v
