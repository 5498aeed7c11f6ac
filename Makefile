# Joinville-VPU build and test entry points

SHELL := /bin/bash
export TMPDIR := /tmp

RTL_F     := rtl/jv.f
LSU_F     := rtl/jv_lsu.f
CLUSTER_F := rtl/jv_cluster.f
LSU_UNITS := jv_lsu_req jv_lsu_agen jv_lsu_tlb jv_lsu_load jv_lsu_csr jv_lsu_store jv_lsu
SIM_F     := dv/sim.f
TOP       := jv_top
BUILD     := build
VERILATOR ?= verilator
NPROC     := $(shell nproc)

# files of the vector unit's list that the load-store unit uses, for builds of jv_lsu alone
LSU_SHARED := rtl/jv_ram_1r1w.v

.PHONY: all lint test elab reduced format synth mutants clean lint-lsu elab-lsu

all: lint test elab

# every shipped build: the vector unit, the load-store unit and its units, the cluster
lint: lint-lsu
	$(VERILATOR) --lint-only -Wall -Irtl rtl/jv_lint.vlt -f $(RTL_F) dv/models/fakeregfile_64x64.v --top-module $(TOP)
	slang -q -Irtl -f $(RTL_F) dv/models/fakeregfile_64x64.v --top $(TOP)
	$(VERILATOR) --lint-only -Wall -Irtl rtl/jv_lint.vlt -f $(CLUSTER_F) dv/models/fakeregfile_64x64.v --top-module jv_cluster
	slang -q -Irtl -f $(CLUSTER_F) dv/models/fakeregfile_64x64.v --top jv_cluster

lint-lsu:
	for unit in $(LSU_UNITS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl rtl/jv_lint.vlt -f $(LSU_F) $(LSU_SHARED) dv/models/fakeregfile_64x64.v --top-module $$unit || exit 1; \
	  slang -q -Irtl -f $(LSU_F) $(LSU_SHARED) dv/models/fakeregfile_64x64.v --top $$unit || exit 1; \
	done

elab-lsu:
	mkdir -p $(BUILD)/elab
	for unit in $(LSU_UNITS); do \
	  TOP=$$unit yosys -q -l $(BUILD)/elab/$$unit.log -c syn/elab_lsu.tcl || exit 1; \
	done

test:
	bash dv/run_all.sh

elab: elab-lsu
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	TOP=jv_cluster yosys -q -l $(BUILD)/elab/jv_cluster.log -c syn/elab.tcl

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
