-F ../../rtl/dsq/dsq.f
../checkers/cw_fifo_checker.sv
../checkers/cw_dsq_checker.sv
tb_dsq_pkg.sv
tb_dsq.sv
