# Joinville-VPU build and test entry points

SHELL := /bin/bash
export TMPDIR := /tmp

RTL_F     := rtl/jv.f
SIM_F     := dv/sim.f
TOP       := jv_top
BUILD     := build
VERILATOR ?= verilator
NPROC     := $(shell nproc)

.PHONY: all lint test elab reduced format synth mutants clean

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/jv_lint.vlt -f $(RTL_F) dv/models/fakeregfile_64x64.v --top-module $(TOP)
	slang -q -Irtl -f $(RTL_F) dv/models/fakeregfile_64x64.v --top $(TOP)

test:
	bash dv/run_all.sh

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# lint, elaboration and smoke test at the reduced size, also run by make test
reduced:
	bash dv/run_reduced.sh

format:
	@command -v verible-verilog-format > /dev/null || { echo "verible-verilog-format not found"; exit 1; }
	@bad=""; \
	for file in rtl/*.v; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || bad="$$bad $$file"; \
	done; \
	if [ -n "$$bad" ]; then echo "not in Verible's format:$$bad"; exit 1; fi

synth:
	bash syn/run_synth.sh $(TOP)

mutants:
	JOBS=$(NPROC) bash dv/mutants/run.sh

-include dv/cov/cov.mk
-include dv/formal/formal.mk
-include dv/murphi/murphi.mk
-include syn/pnr/pnr.mk
-include syn/gates.mk

clean:
	rm -rf $(BUILD)
