tb_gate.sv
