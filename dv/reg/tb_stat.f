-F ../../rtl/reg/reg.f
../checkers/cw_stat_checker.sv
tb_stat.sv
