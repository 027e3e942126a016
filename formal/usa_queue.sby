[tasks]
bound
rule

[options]
mode prove
depth 16
timeout 600

[engines]
abc pdr

[script]
bound: read_slang --top cw_usa_cut_formal -I . cw_usa_cut_formal.sv cw_usa_track.v cw_usa_cut.v
rule: read_slang --top cw_usa_cut_formal -I . -D RECEIVER_RULE cw_usa_cut_formal.sv cw_usa_track.v cw_usa_cut.v
prep -top cw_usa_cut_formal

[files]
cw_usa_cut_formal.sv
../rtl/usa/cw_usa_cut.v
../rtl/usa/cw_usa_track.v
../rtl/usa/cw_usa.vh
../rtl/include/cw_params.vh
../rtl/include/cw_formats.vh
