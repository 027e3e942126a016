-F ../common/common.f
+incdir+.
cw_usd_split.v
cw_usd_disc.v
cw_usd_rtab.v
cw_usd_walk_lost.v
cw_usd_walk.v
cw_usd_loss.v
cw_usd_emit.v
cw_usd_parse.v
cw_usd_rsm.v
cw_usd_egr.v
cw_usd_buf.v
cw_usd_regs.v
cw_usd.v
