# Netlist simulation: the simulator's options for a gate-level run

# Cell models carry no timing we use, and the netlist starts from X
GATE_SIM_THREADS ?= 3
GATE_SIM_OPTIONS = -nospecify --threads $(GATE_SIM_THREADS)
