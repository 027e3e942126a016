-F ../common/common.f
+incdir+../include
+incdir+../dsq
+incdir+../dsf
+incdir+../enc
+incdir+../bwa
+incdir+../usa
+incdir+../dec
+incdir+../usd
../reg/cw_reg.v
../dsq/cw_dsq_counter.v
../dsq/cw_dsq_cfg.v
../dsq/cw_dsq_freelist.v
../dsq/cw_dsq_ingress.v
../dsq/cw_dsq_engine.v
../dsq/cw_dsq_reader.v
../dsq/cw_dsq.v
../dsf/cw_dsf_pack.v
../dsf/cw_dsf_build.v
../dsf/cw_dsf_phy.v
../dsf/cw_dsf_regs.v
../enc/cw_enc_rotate.v
../enc/cw_enc_regroup.v
../enc/cw_enc_accum.v
../enc/cw_enc.v
../bwa/cw_bwa_len.v
../bwa/cw_bwa_min8.v
../bwa/cw_bwa_tables.v
../bwa/cw_bwa_compile.v
../bwa/cw_bwa_publish.v
../bwa/cw_bwa.v
../usa/cw_usa_regs.v
../usa/cw_usa_cmd.v
../usa/cw_usa_corr.v
../usa/cw_usa_track.v
../usa/cw_usa_cut.v
../usa/cw_usa.v
../dec/cw_dec_in.v
../dec/cw_dec_layer.v
../dec/cw_dec_core.v
../dec/cw_dec_out.v
../dec/cw_dec.v
../usd/cw_usd_split.v
../usd/cw_usd_walk.v
../usd/cw_usd_loss.v
../usd/cw_usd_emit.v
../usd/cw_usd_parse.v
../usd/cw_usd_rsm.v
../usd/cw_usd_egr.v
../usd/cw_usd.v
cw_olt.v
