mutants:
	$(PYTHON) dv/mutants/run.py
