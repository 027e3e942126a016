-F ../../rtl/dsf/dsf.f
../checkers/cw_stream_checker.sv
../checkers/cw_fifo_checker.sv
../checkers/cw_dsf_checker.sv
dsf_tb_pkg.sv
tb_dsf_build.sv
