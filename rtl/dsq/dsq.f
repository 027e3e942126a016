-F ../common/common.f
+incdir+.
cw_dsq_counter.v
cw_dsq_cfg.v
cw_dsq_freelist.v
cw_dsq_ingress.v
cw_dsq_engine.v
cw_dsq_reader.v
cw_dsq.v
