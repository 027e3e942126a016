-F ../common/common.f
cw_reg.v
cw_stat_bank.v
cw_stat_los.v
cw_stat.v
