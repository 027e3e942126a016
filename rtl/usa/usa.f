-F ../common/common.f
+incdir+.
cw_usa_regs.v
cw_usa_cmd.v
cw_usa_corr.v
cw_usa_track.v
cw_usa_cut.v
cw_usa.v
