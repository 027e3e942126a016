+incdir+../../rtl/include
+incdir+.
cw_tb_if.sv
cw_tb_pkg.sv
