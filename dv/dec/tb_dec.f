-F ../../rtl/dec/dec.f
../checkers/cw_fifo_checker.sv
../checkers/cw_dec_checker.sv
tb_dec.sv
