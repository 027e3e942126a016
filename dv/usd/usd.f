-F ../../rtl/usd/usd.f
../checkers/cw_usd_checker.sv
usd_tb_pkg.sv
tb_usd.sv
