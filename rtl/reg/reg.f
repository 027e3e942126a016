-F ../common/common.f
cw_reg.v
