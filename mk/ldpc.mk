# LDPC code table and NumPy model

PYTHON ?= python3
BUILD ?= build
LDPC_BUILD := $(BUILD)/ldpc

UNIT_TESTS += test-ldpc

.PHONY: ldpc-table test-ldpc target-ldpc-ref

# regenerate the tables and compare them with the committed ones
ldpc-table:
	mkdir -p $(LDPC_BUILD)
	$(PYTHON) dv/model/gen_ldpc_table.py --girth --out $(LDPC_BUILD)/cw_ldpc_table.vh \
	  --banks-out $(LDPC_BUILD)/cw_dec_banks.vh > $(LDPC_BUILD)/table.log
	cmp $(LDPC_BUILD)/cw_ldpc_table.vh rtl/include/cw_ldpc_table.vh
	cmp $(LDPC_BUILD)/cw_dec_banks.vh rtl/dec/cw_dec_banks.vh
	tail -n 8 $(LDPC_BUILD)/table.log

test-ldpc: ldpc-table
	cd dv/model && $(PYTHON) test_ldpc.py

# decoder reference figures, 2,000 codewords per channel
target-ldpc-ref:
	mkdir -p $(LDPC_BUILD)
	$(PYTHON) dv/model/ldpc.py --codewords 2000 --seed 1 > $(LDPC_BUILD)/reference.txt
	cat $(LDPC_BUILD)/reference.txt
