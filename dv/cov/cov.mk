# line, branch, toggle and cover-point coverage of the top-level test list
.PHONY: coverage

coverage:
	python3 dv/cov/coverage.py $(if $(JOBS),-j $(JOBS))
