-F ../common/common.f
+incdir+.
cw_bwa_len.v
cw_bwa_min8.v
cw_bwa_tables.v
cw_bwa_compile.v
cw_bwa_publish.v
cw_bwa.v
