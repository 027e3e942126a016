-F ../common/classes.f
tb_loop.sv
