-F ../../rtl/common/common.f
../checkers/cw_fifo_checker.sv
../checkers/cw_skid_checker.sv
tb_common.sv
