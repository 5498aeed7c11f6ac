# SymbiYosys proofs of dv/formal, included by the top-level Makefile

.PHONY: formal

formal:
	bash dv/formal/run.sh
