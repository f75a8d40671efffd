# Boyle-SMT build and test targets

include tools/tools.mk
include tools/pnr.mk

RTL_F     := rtl/bsm_core.f
TOP       := bsm_core
BUILD     := build
SEED      ?= 1
UNITS     ?= $(sort $(notdir $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f))))

export SIM SIM_TOP SIM_SEED VERILATOR

.PHONY: all ci ci-suites ci-programs lint lint-verilator lint-slang lint-macro-pins elab test unit-tests \
        spike-check throughput mutants formal model synth clean coverage pnr pnr-units gate-sim

all: ci

# Job count of a sub-make. Under make ci every suite draws its jobs from the
# one pool of the top make, so none is given a count of its own.
CORES := $(shell nproc 2>/dev/null || echo 2)
CI_JOBS ?= $(CORES)
sub_jobs = $(if $(CI_POOL),,-j$(1))

# Steps that run outside the pool. The coverage build heads the longest
# chain, so it may take up to four cores, and the mutants take one core
# below eight.
CI_BUILD_JOBS ?= $(shell echo $$(( $(CI_JOBS) > 4 ? 4 : $(CI_JOBS) )))
CI_MUTANT_JOBS ?= $(shell echo $$(( $(CI_JOBS) >= 8 ? 2 : 1 )))

# Every suite at once, after the programs that several of them run
ci:
	@echo "ci: $(CI_JOBS) jobs, $(CI_BUILD_JOBS) for the coverage build, $(CI_MUTANT_JOBS) for the mutants"
	@$(MAKE) --no-print-directory -k -j$(CI_JOBS) CI_POOL=1 COV_BUILD_JOBS=$(CI_BUILD_JOBS) \
	  MUTANT_JOBS=$(CI_MUTANT_JOBS) ci-suites

CI_SUITES := coverage test-top throughput test-upsets formal mutants unit-tests spike-check lint elab
CI_TIMED := $(addprefix ci-suite-,ci-programs $(CI_SUITES))

.PHONY: $(CI_TIMED)

ci-suites: ci-suite-ci-programs .WAIT $(addprefix ci-suite-,$(CI_SUITES))

# One suite in a make of its own, timed. The sub-make draws its jobs from the
# pool of this one.
$(CI_TIMED): ci-suite-%:
	+@bash dv/scripts/suite_time.sh $* $(MAKE) --no-print-directory $*

ci-programs: top-programs upset-programs top-compile

# Macro build, which synthesis and layout read. Lint takes the macros from
# port stubs, which simulation never reads.
MACRO_DEFINE   := BSM_ASAP7_MACROS
MACRO_STUBS    := syn/bsm_asap7_macros.sv
MACRO_PLATFORM := $(FLOW_HOME)/platforms/asap7

# No unit of the core uses the 256 x 32 macro, so its branch of the wrapper
# is linted with the wrapper as top
RAM_1RW_FILES  := rtl/bsm_ram_1rw.sv rtl/bsm_ram_1rw_model.sv

# Lint every shipped build
lint: lint-verilator lint-slang lint-macro-pins

lint-verilator:
	@echo "lint: verilator on $(RTL_F)"
	$(LINT_VERILATOR) rtl/bsm_lint.vlt -f $(RTL_F) --top-module $(TOP)
	@echo "lint: verilator on $(RTL_F) with the macros"
	$(LINT_VERILATOR) rtl/bsm_lint.vlt +define+$(MACRO_DEFINE) $(MACRO_STUBS) -f $(RTL_F) --top-module $(TOP)
	@echo "lint: verilator on the 256 x 32 macro branch of bsm_ram_1rw"
	$(LINT_VERILATOR) rtl/bsm_lint.vlt +define+$(MACRO_DEFINE) $(MACRO_STUBS) $(RAM_1RW_FILES) \
	  --top-module bsm_ram_1rw -GDEPTH=256 -GWIDTH=32

lint-slang:
	@echo "lint: slang on $(RTL_F)"
	$(LINT_SLANG) -f $(RTL_F) --top $(TOP)
	@echo "lint: slang on $(RTL_F) with the macros"
	$(LINT_SLANG) +define+$(MACRO_DEFINE) $(MACRO_STUBS) -f $(RTL_F) --top $(TOP)
	@echo "lint: slang on the 256 x 32 macro branch of bsm_ram_1rw"
	$(LINT_SLANG) +define+$(MACRO_DEFINE) $(MACRO_STUBS) $(RAM_1RW_FILES) --top bsm_ram_1rw -G DEPTH=256 -G WIDTH=32

# Check the stubs' ports against the macros' LEF and Liberty files
lint-macro-pins:
	python3 syn/check_macro_stubs.py $(MACRO_STUBS) $(MACRO_PLATFORM)

# Check the elaborated design for latches, loops and bad drivers, in the
# default build and the macro build
ELAB_LOGS := $(addprefix $(BUILD)/elab/,elab.log read.log macros_elab.log macros_read.log)

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP)"
	$(ELAB_LINT) --top $(TOP) -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	$(ELAB_READ) $(TOP) $(RTL_F) > $(BUILD)/elab/read.log 2>&1 || (cat $(BUILD)/elab/read.log; exit 1)
	@echo "elab: $(TOP) with the macros"
	$(ELAB_LINT) --top $(TOP) $(call ELAB_MACRO_ARGS,$(MACRO_DEFINE),$(MACRO_STUBS)) -f $(RTL_F) \
	  > $(BUILD)/elab/macros_elab.log 2>&1 || (cat $(BUILD)/elab/macros_elab.log; exit 1)
	$(ELAB_READ) $(TOP) $(RTL_F) $(MACRO_DEFINE) > $(BUILD)/elab/macros_read.log 2>&1 \
	  || (cat $(BUILD)/elab/macros_read.log; exit 1)
	@if $(ELAB_FINDINGS) $(ELAB_LOGS); then \
	  echo "elab: the findings above fail the check"; exit 1; \
	else echo "elab: no findings"; fi

# Unit tests, top-level tests and the mutants of units whose tests pass
test: unit-tests spike-check test-top throughput test-upsets mutants

# Seed lists of unit testbenches that run more than once. A unit without a
# list runs on SEED alone.
UNIT_SEEDS_rob ?= 1 2 3 10 12 16 22 25

unit-tests:
	@$(foreach unit,$(UNITS),UNIT_SEEDS_$(unit)="$(or $(UNIT_SEEDS_$(unit)),$(SEED))") \
	  bash dv/scripts/run_units.sh $(BUILD)/unit $(SEED) $(UNITS)

MUTANT_JOBS ?= $(TOP_JOBS)

mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) bash dv/scripts/run_mutants.sh $(BUILD)/mutants dv/mutants/mutants.tsv \
	  dv/mutants/ci_units.txt

# Formal proofs, one folder per proof, run side by side
FORMAL_PROOFS ?= $(sort $(patsubst dv/formal/%/,%,$(dir $(wildcard dv/formal/*/*.sby))))
FORMAL_JOBS ?= 2
FORMAL_KNOWN_ISSUES := dv/formal/known_issues.tsv

.PHONY: formal-runs $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@rm -f $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(FORMAL_JOBS)) -k formal-runs || true
	@bash dv/scripts/run_formal.sh summary $(BUILD)/formal $(FORMAL_KNOWN_ISSUES) $(FORMAL_PROOFS)

formal-runs: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@bash dv/scripts/run_formal.sh run $(BUILD)/formal $(FORMAL_KNOWN_ISSUES) $*

# Unbounded attempts at the bounded proofs, outside CI. Each may use far more
# than the CI budget, so each gets a processor-time limit (seconds).
FORMAL_UNBOUNDED := ownership_prove store_release_prove
FORMAL_UNBOUNDED_CPU ?= 2400
FORMAL_UNBOUNDED_TIMEOUT ?= 10800

.PHONY: formal-unbounded $(addprefix formal-,$(FORMAL_UNBOUNDED))

formal-unbounded: $(addprefix formal-,$(FORMAL_UNBOUNDED))

formal-ownership_prove: FORMAL_UNBOUNDED_SCRIPT := dv/formal/ownership/ownership_prove.sby
formal-store_release_prove: FORMAL_UNBOUNDED_SCRIPT := dv/formal/store_release/store_release_prove.sby

$(addprefix formal-,$(FORMAL_UNBOUNDED)): formal-%:
	@FORMAL_CPU_LIMIT=$(FORMAL_UNBOUNDED_CPU) FORMAL_TIMEOUT=$(FORMAL_UNBOUNDED_TIMEOUT) \
	  bash dv/scripts/run_formal.sh run $(BUILD)/formal $(FORMAL_KNOWN_ISSUES) $* \
	  $(FORMAL_UNBOUNDED_SCRIPT)
	@[ "$$(cat $(BUILD)/formal/$*.result)" = PASS ]

# Split-mode throughput windows. The recipe is marked as recursive, so that
# the make that the script starts draws its jobs from the caller's pool.
throughput:
	+@bash dv/scripts/throughput.sh $(BUILD)/top/run

# Protocol models, outside CI
model:
	@bash dv/murphi/run_models.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

-include dv/top.mk
-include dv/upset.mk
include dv/coverage.mk

# Reference model against Spike, on its own programs and the top-level ones
include dv/spike.mk

# Synthesis and timing of the full-size core at the slow corner
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(TOP) $(RTL_F) syn/bsm_core.sdc $(BUILD)/synth BSM_ASAP7_MACROS > $(BUILD)/synth/synth.log 2>&1 || (tail -n 30 $(BUILD)/synth/synth.log; exit 1)
	python3 syn/unit_cells.py $(BUILD)/synth/$(TOP).v $(TOP) > $(BUILD)/synth/units.rpt
	@cat $(BUILD)/synth/units.rpt
	@$(SYNTH_REPORT) $(BUILD)/synth
	@cat $(BUILD)/synth/failing_units.rpt $(BUILD)/synth/estimate_paths.rpt
	@$(REGISTER_CHECK) syn/safety_registers.txt $(BUILD)/synth/registers.rpt > $(BUILD)/synth/registers.log; \
	status=$$?; tail -n 1 $(BUILD)/synth/registers.log; \
	if [ $$status -ne 0 ]; then grep "failed:\|not checked" $(BUILD)/synth/registers.log | head -n 20; exit 1; fi

# Layout unit by unit, the equivalence of each routed unit, the netlist
# simulation of the synthesized core and the sign-off table
PNR_UNITS ?= alu decode csr muldiv thread_select bypass regfile issue_queue redundancy rename fetch lsu \
             rob
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_PROGRAM ?= isa

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-units || status=1; \
	$(MAKE) --no-print-directory gate-sim || status=1; \
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

pnr-units:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(PNR_UNIT_RUN) $$unit $(PNR_DIR)/$$unit || status=1; \
	done; \
	exit $$status

gate-sim: $(TOP_BUILD)/prog/$(GATE_PROGRAM).hex
	@test -f $(GATE_NETLIST) || (echo "gate-sim: no netlist $(GATE_NETLIST), run make synth first"; exit 1)
	@mkdir -p $(BUILD)/gate
	@echo "gate-sim: $(GATE_PROGRAM) on $(GATE_NETLIST)"
	@$(SIM) -f dv/gate/bsm_gate_tb.f $(GATE_CELLS) $(GATE_NETLIST) $(SIM_TOP) bsm_gate_tb $(SIM_SEED) 1 \
	  $(GATE_SIM_OPTS) +IMAGE=$(TOP_BUILD)/prog/$(GATE_PROGRAM).hex $(TOP_FETCH_ARGS) \
	  > $(BUILD)/gate/$(GATE_PROGRAM).log 2>&1; \
	status=$$?; tail -n 8 $(BUILD)/gate/$(GATE_PROGRAM).log; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $(BUILD)/gate/$(GATE_PROGRAM).log; then \
	  echo "gate-sim: 1 passed, 0 failed"; else echo "gate-sim: 0 passed, 1 failed"; exit 1; fi
