-F ../common/common.f
+incdir+../include
+incdir+.
cw_enc_rotate.v
cw_enc_regroup.v
cw_enc_accum.v
cw_enc_regs.v
cw_enc.v
