-F ../../rtl/reg/reg.f
../checkers/cw_reg_checker.sv
tb_reg.sv
