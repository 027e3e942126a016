-F ../../rtl/aes/aes.f
../checkers/cw_stream_checker.sv
../checkers/cw_fifo_checker.sv
../checkers/cw_aes_checker.sv
aes_tb_if.sv
aes_tb_pkg.sv
tb_aes.sv
