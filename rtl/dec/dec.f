-F ../common/common.f
+incdir+.
cw_dec_ram.v
cw_dec_in.v
cw_dec_layer.v
cw_dec_core.v
cw_dec_check.v
cw_dec_out.v
cw_dec.v
