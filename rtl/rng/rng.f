-F ../common/common.f
+incdir+.
cw_rng_regs.v
cw_rng_disc.v
cw_rng_look.v
cw_rng_ctx.v
cw_rng_quiet.v
cw_rng_decide.v
cw_rng_filter.v
cw_rng_queues.v
cw_rng_ctl.v
cw_rng.v
