# Netlist simulation: the simulator's options for a gate-level run

# Cell models carry no timing we use, and the netlist starts from X. More
# threads gave no shorter run of hello and cost more CPU time and memory.
GATE_SIM_THREADS ?= 1
GATE_SIM_OPTIONS = -nospecify --threads $(GATE_SIM_THREADS)
