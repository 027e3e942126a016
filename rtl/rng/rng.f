-F ../common/common.f
+incdir+.
cw_rng_regs.v
cw_rng_disc.v
cw_rng_ctl.v
cw_rng.v
