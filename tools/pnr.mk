# Layout, equivalence and netlist simulation commands, included by the Makefile

PNR_DIR       ?= $(BUILD)/pnr
PNR_CORES     ?= 3
EQUIV_WALL    ?= 3600
PNR_UNIT_RUN  ?= PNR_CORES=$(PNR_CORES) EQUIV_WALL=$(EQUIV_WALL) bash tools/pnr_unit.sh

# Netlist simulation: the platform's cell models, without their timing
GATE_CELLS    ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_OPTS ?= -nospecify
