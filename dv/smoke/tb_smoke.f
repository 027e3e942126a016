-F ../../rtl/top/olt.f
tb_smoke.sv
