[options]
mode prove
depth 20
timeout 600

[engines]
abc pdr

[script]
read_slang --top cw_reg_formal -I . cw_reg_formal.sv cw_reg.v
prep -top cw_reg_formal

[files]
cw_reg_formal.sv
../rtl/reg/cw_reg.v
../rtl/include/cw_params.vh
