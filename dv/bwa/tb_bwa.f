-F ../../rtl/bwa/bwa.f
../checkers/cw_stream_checker.sv
../checkers/cw_fifo_checker.sv
../checkers/cw_bwa_checker.sv
bwa_tb_pkg.sv
tb_bwa.sv
