# Murphi models of dv/murphi, included by the top-level Makefile and run outside CI

.PHONY: model

model:
	bash dv/murphi/run.sh
