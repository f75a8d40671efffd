# Tool commands, included by the Makefile

# Simulation. Every run keeps to one thread, because the suites run many
# simulations side by side, and worker threads then cost about twice the
# processor time of the run itself.
SIM_THREADS    ?= 1
SIM            ?= poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS)
SIM_TOP        ?= --top
SIM_SEED       ?= --seed
SIM_DEFINE     ?= -D

# Compiled-design cache of the simulator: folder. Runs of the same sources and
# options load the kept build instead of compiling again.
SIM_CACHE       = --cache $(1)

# Lint
VERILATOR      ?= verilator
LINT_VERILATOR ?= $(VERILATOR) --lint-only -Wall -Wno-MULTITOP
LINT_SLANG     ?= slang -Werror

# Elaboration check for latches, loops and bad drivers, then the synthesis
# front end, which warns about reads that can pass the end of an array
ELAB_LINT      ?= gatesyn lint --rules chip --no-latches
ELAB_READ      ?= gatesyn tools/elab.tcl

# Elaboration check of the macro build: define, stub files. The lint step
# reads no Liberty file, so it takes the macros from their port stubs as
# empty black boxes. The front end links the macros' Liberty files instead.
ELAB_MACRO_ARGS = -D $(1) --empty-blackboxes $(addprefix --ours ,$(2))

# Synthesis, layout and equivalence
SYNTH          ?= gatesyn
PNR            ?= laypnr
EQUIV          ?= eqcheck

# Lines of the elaboration log that are findings
ELAB_FINDINGS  ?= grep -E "^(Warning|ERROR)"

# Synthesis of one build: top, file list, constraints, output folder
SYNTH_RUN      ?= $(SYNTH) tools/synth.tcl

# Timing summary of a synthesis folder: worst slacks, failing endpoints by
# unit and the worst distinct paths of the layout estimate
SYNTH_REPORT   ?= python3 tools/synth_report.py

# Check of the safety registers in the register record of a synthesis: list,
# record. Fails where a listed register was joined with another or dropped.
REGISTER_CHECK ?= python3 tools/register_record.py

# Random start state of one module's flops: seed, module
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)
