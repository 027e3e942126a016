-F ../common/common.f
+incdir+.
cw_bwa_len.v
cw_bwa_min8.v
cw_bwa_tables.v
cw_bwa_gather.v
cw_bwa_compile.v
cw_bwa_order.v
cw_bwa_reports.v
cw_bwa_demand.v
cw_bwa_grant.v
cw_bwa_charge.v
cw_bwa_budget.v
cw_bwa_class.v
cw_bwa_place.v
cw_bwa_merge.v
cw_bwa_publish.v
cw_bwa_regs.v
cw_bwa_seq.v
cw_bwa.v
