-F ../common/common.f
+incdir+../include
+incdir+../dsq
+incdir+../dsf
+incdir+../enc
+incdir+../bwa
+incdir+../usa
+incdir+../dec
+incdir+../usd
+incdir+../rng
+incdir+../aes
+incdir+../msg
../reg/cw_reg.v
../reg/cw_stat_bank.v
../reg/cw_stat_los.v
../reg/cw_stat.v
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
../enc/cw_enc_regs.v
../enc/cw_enc.v
../bwa/cw_bwa_len.v
../bwa/cw_bwa_min8.v
../bwa/cw_bwa_tables.v
../bwa/cw_bwa_gather.v
../bwa/cw_bwa_compile.v
../bwa/cw_bwa_order.v
../bwa/cw_bwa_reports.v
../bwa/cw_bwa_demand.v
../bwa/cw_bwa_grant.v
../bwa/cw_bwa_charge.v
../bwa/cw_bwa_budget.v
../bwa/cw_bwa_class.v
../bwa/cw_bwa_place.v
../bwa/cw_bwa_merge.v
../bwa/cw_bwa_publish.v
../bwa/cw_bwa_regs.v
../bwa/cw_bwa_seq.v
../bwa/cw_bwa.v
../usa/cw_usa_regs.v
../usa/cw_usa_cmd.v
../usa/cw_usa_corr.v
../usa/cw_usa_track.v
../usa/cw_usa_cut.v
../usa/cw_usa.v
../dec/cw_dec_ram.v
../dec/cw_dec_in.v
../dec/cw_dec_layer.v
../dec/cw_dec_core.v
../dec/cw_dec_check.v
../dec/cw_dec_out.v
../dec/cw_dec.v
../usd/cw_usd_split.v
../usd/cw_usd_disc.v
../usd/cw_usd_rtab.v
../usd/cw_usd_walk_lost.v
../usd/cw_usd_walk.v
../usd/cw_usd_loss.v
../usd/cw_usd_emit.v
../usd/cw_usd_parse.v
../usd/cw_usd_rsm.v
../usd/cw_usd_egr.v
../usd/cw_usd_buf.v
../usd/cw_usd_regs.v
../usd/cw_usd.v
../rng/cw_rng_regs.v
../rng/cw_rng_disc.v
../rng/cw_rng_look.v
../rng/cw_rng_ctx.v
../rng/cw_rng_quiet.v
../rng/cw_rng_decide.v
../rng/cw_rng_filter.v
../rng/cw_rng_queues.v
../rng/cw_rng_ctl.v
../rng/cw_rng.v
../aes/cw_aes_sbox.v
../aes/cw_aes_round.v
../aes/cw_aes_pipe.v
../aes/cw_aes_keys.v
../aes/cw_aes_regs.v
../aes/cw_aes_ds.v
../aes/cw_aes_us.v
../aes/cw_aes.v
../msg/cw_msg_ingress.v
../msg/cw_msg_sweep.v
../msg/cw_msg_decide.v
../msg/cw_msg_free.v
../msg/cw_msg_queue.v
../msg/cw_msg_egress.v
../msg/cw_msg_cpu_out.v
../msg/cw_msg_regs.v
../msg/cw_msg.v
cw_olt.v
