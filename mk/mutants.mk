mutants:
	@rm -f $(CHECK_TIMES)/$@.txt
	$(TIMED) $(PYTHON) dv/mutants/run.py

# waived mutants, proved equal to the RTL by the equivalence checker
mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --tool $(MUTANT_EQUIV) --libs "$(SYN_LIBS)" \
	  --dont-use "$(SYN_DONT_USE)" --sdc $(SYN_SDC)

.PHONY: mutants-equiv
