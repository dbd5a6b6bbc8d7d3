# SymbiYosys proofs and cover checks, FORMAL_JOBS at a time (3 by default)

.PHONY: formal

formal:
	python3 formal/run_formal.py --build build/formal
