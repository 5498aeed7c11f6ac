# gate-level simulation of the synthesized netlist, after make synth
.PHONY: gates

gates:
	bash syn/gates.sh
