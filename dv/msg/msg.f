-F ../../rtl/msg/msg.f
../checkers/cw_stream_checker.sv
../checkers/cw_fifo_checker.sv
../checkers/cw_msg_checker.sv
msg_tb_pkg.sv
tb_msg.sv
