-F ../../rtl/usa/usa.f
../checkers/cw_usa_checker.sv
usa_env_pkg.sv
tb_usa.sv
