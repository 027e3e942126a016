-F ../common/classes.f
../checkers/cw_stream_checker.sv
tb_gate.sv
