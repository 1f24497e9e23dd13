# Gate-level simulation of the synthesized product netlist in Poppy, outside CI

GATES_OUT ?= $(BUILD)/gates

gates:
	GATES_OUT=$(GATES_OUT) bash tools/gates.sh
