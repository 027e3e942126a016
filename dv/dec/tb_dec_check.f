-F ../../rtl/dec/dec.f
tb_dec_check.sv
