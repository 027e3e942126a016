-F ../../rtl/reg/reg.f
tb_stat.sv
