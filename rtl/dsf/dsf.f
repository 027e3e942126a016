-F ../common/common.f
+incdir+.
cw_dsf_pack.v
cw_dsf_build.v
cw_dsf_phy.v
cw_dsf_regs.v
