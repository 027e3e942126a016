# SymbiYosys proofs; each .sby holds its own time limit
FORMAL_PROOFS := formal/fifo.sby:flop formal/fifo.sby:ram formal/reg_apb.sby
FORMAL_PROOFS += formal/usa_queue.sby:bound formal/usa_queue.sby:rule formal/dec_order.sby formal/dsq_cells.sby
FORMAL_PROOFS += formal/usd_order.sby:check formal/usd_order.sby:cover formal/usd_order.sby:frame
FORMAL_PROOFS += formal/dec_out.sby:prove formal/dec_out.sby:cover
FORMAL_PROOFS += formal/dsq_queues.sby:check formal/dsq_queues.sby:cover

.PHONY: formal

formal:
	@rm -f $(CHECK_TIMES)/$@.txt
	$(TIMED) $(PYTHON) formal/run.py --known dv/known_failures.txt --out $(BUILD)/formal $(FORMAL_PROOFS)
FORMAL_PROOFS += formal/msg_queue.sby:own formal/msg_queue.sby:kept formal/msg_queue.sby:bound
