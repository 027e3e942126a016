-F ../common/common.f
+incdir+.
cw_msg_ingress.v
cw_msg_sweep.v
cw_msg_decide.v
cw_msg_free.v
cw_msg_queue.v
cw_msg_egress.v
cw_msg_cpu_out.v
cw_msg_regs.v
cw_msg.v
