-F ../../rtl/enc/enc.f
../checkers/cw_fifo_checker.sv
../checkers/cw_enc_checker.sv
tb_enc.sv
