-F ../../rtl/common/common.f
../checkers/cw_fifo_checker.sv
tb_common.sv
