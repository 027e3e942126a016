-F ../common/common.f
+incdir+../include
+incdir+.
cw_aes_sbox.v
cw_aes_round.v
cw_aes_pipe.v
cw_aes_keys.v
cw_aes_regs.v
cw_aes_ds.v
cw_aes_us.v
cw_aes.v
