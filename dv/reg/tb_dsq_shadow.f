-F ../../rtl/dsq/dsq.f
tb_dsq_shadow.sv
