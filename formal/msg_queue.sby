[tasks]
own
kept
bound

[options]
own: mode bmc
own: depth 32
kept: mode prove
bound: mode bmc
bound: depth 44
timeout 600

[engines]
own: abc bmc3
kept: abc pdr
bound: abc bmc3

[script]
own: read_slang --top cw_msg_formal -D CHECK_OWNERSHIP -I . cw_msg_formal.sv cw_msg_ingress.v cw_msg_queue.v cw_msg_decide.v cw_msg_sweep.v cw_msg_free.v cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
kept: read_slang --top cw_msg_formal -D CHECK_KEPT -I . cw_msg_formal.sv cw_msg_ingress.v cw_msg_queue.v cw_msg_decide.v cw_msg_sweep.v cw_msg_free.v cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
bound: read_slang --top cw_msg_formal -D CHECK_BOUND -I . cw_msg_formal.sv cw_msg_ingress.v cw_msg_queue.v cw_msg_decide.v cw_msg_sweep.v cw_msg_free.v cw_fifo.v cw_fifo_ram.v cw_ram_1r1w.v
prep -top cw_msg_formal

[files]
cw_msg_formal.sv
../rtl/msg/cw_msg_ingress.v
../rtl/msg/cw_msg_queue.v
../rtl/msg/cw_msg_decide.v
../rtl/msg/cw_msg_sweep.v
../rtl/msg/cw_msg_free.v
../rtl/msg/cw_msg_defs.vh
../rtl/common/cw_fifo.v
../rtl/common/cw_fifo_ram.v
../rtl/common/cw_ram_1r1w.v
