# Line, branch and cover-point coverage under Verilator

COV_BUILD ?= $(BUILD)/coverage
COV_JOBS ?= $(TOP_JOBS)
COV_BUILD_JOBS ?= $(COV_JOBS)
COV_TARGET ?= 90
COV_EXCLUSIONS ?= dv/coverage/exclusions.tsv
COV_VERILATOR_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
                       -Wno-fatal -Wno-lint -Wno-style
COV_TB := $(COV_BUILD)/top/bsm_tb

# Compile the top-level model at -O2 in place of the default -Os, which took
# five times as long per file as -O0. At -O2 the whole build took 666 s of
# processor time, no more than at -O1, and sort ran in 100 s against 163 s.
# The code that runs once at the start (the Slow files) is not optimized.
COV_OPT := -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# Top-level runs, each a test of test-top with its own program and arguments
COV_SPLIT := isa exceptions interrupts csr privilege atomics store_amo irq_amo device wide \
             store_error smt_sort_crc smt_matmul_listwalk interrupts_hart1 store_amo_stall stall_isa \
             stall_random
COV_FLUSH := $(TOP_FLUSH)
COV_SHARED := $(TOP_SHARED)
COV_RESET := reset_random apb_isa
COV_RANDOM := random_1 random_2 random_3 random_4 random_5 random_6
COV_MODE := parked_crc $(TOP_MODE_SWITCH) switch_parked_redundant red_random_1 red_random_2 \
            rob_cap_parked
COV_DIVERGE := $(addprefix diverge_,$(TOP_MODE_UNITS)) diverge_persistent diverge_store_release \
               diverge_drain diverge_drain_persistent diverge_pair_amo diverge_pair_lrsc \
               diverge_pair_device diverge_sweep_1 diverge_sweep_2 diverge_sweep_3 \
               diverge_switch diverge_switch_parked mispredict_diverge_t0 mispredict_diverge_t1
COV_UPSET := upset_map_both upset_map_both_red upset_map_both_double upset_kept_copy \
             upset_kept_copy_red
COV_TESTS ?= $(COV_SPLIT) $(COV_FLUSH) $(COV_SHARED) $(COV_RESET) $(COV_RANDOM) $(COV_MODE) \
             $(COV_DIVERGE) $(COV_UPSET)

# Backpressure on both ports with short programs, in place of sort_stall
COV_STALL_ARGS := +IBACKPRESSURE=300 +IMISS=100 +DBACKPRESSURE=300 +DMISS=200
TOP_PROGRAM_stall_isa := isa
TOP_ARGS_stall_isa := $(COV_STALL_ARGS)
TOP_PROGRAM_stall_random := random_4
TOP_ARGS_stall_random := $(COV_STALL_ARGS)

# Unit testbenches that build under Verilator
COV_UNITS ?= $(UNITS)

COV_TOP_RESULTS := $(addprefix $(COV_BUILD)/run/,$(addsuffix .result,$(COV_TESTS)))
COV_UNIT_RESULTS := $(addprefix $(COV_BUILD)/unit/,$(addsuffix .result,$(COV_UNITS)))

.PHONY: coverage coverage-build coverage-runs coverage-report coverage-summary
.PRECIOUS: $(COV_BUILD)/unit/%/tb

# Build the top-level testbench once
$(COV_TB): $(shell cat $(TOP_RTL_FILES) $(TOP_TB_FILES) 2>/dev/null) $(TOP_ASSERT_FILES)
	@mkdir -p $(COV_BUILD)/top
	@echo "coverage: building bsm_tb_top under Verilator"
	@$(VERILATOR) $(COV_VERILATOR_FLAGS) $(COV_OPT) -j $(COV_BUILD_JOBS) --top-module bsm_tb_top \
	  $(TOP_SIM_FILES) -Mdir $(COV_BUILD)/top/obj -o ../bsm_tb \
	  > $(COV_BUILD)/top/build.log 2>&1 || (tail -n 40 $(COV_BUILD)/top/build.log; exit 1)
	@echo "coverage: bsm_tb_top built"

coverage-build: $(COV_TB)

# One top-level run. The result file holds PASS or FAIL and is written last.
$(COV_BUILD)/run/%.result: $(COV_TB) | top-programs
	@mkdir -p $(dir $@)
	@rm -f $(COV_BUILD)/run/$*.dat
	@echo "coverage: run $* (program $(call top_program,$*))"
	@$(COV_TB) +IMAGE=$(TOP_BUILD)/prog/$(call top_program,$*).hex +SEED=$(call top_seed,$*) \
	  +verilator+seed+$(call top_seed,$*) +verilator+coverage+file+$(COV_BUILD)/run/$*.dat \
	  $(call top_watchdog,$*) $(TOP_ARGS_$*) $(TOP_FETCH_ARGS) > $(COV_BUILD)/run/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $(COV_BUILD)/run/$*.log && \
	  [ -s $(COV_BUILD)/run/$*.dat ]; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "coverage: done $* $$(cat $@) ($$(grep -m1 '^total:' $(COV_BUILD)/run/$*.log || echo no summary))"

# One unit testbench, built and run. The unit testbenches run for seconds,
# so they are compiled without optimization to shorten the build.
$(COV_BUILD)/unit/%/tb: dv/unit/%/files.f $(filter-out +%,$(shell cat dv/unit/*/files.f 2>/dev/null | sort -u))
	@mkdir -p $(dir $@)
	@echo "coverage: building unit $*"
	@$(VERILATOR) $(COV_VERILATOR_FLAGS) -CFLAGS -O0 -j 1 --top-module tb_$* -f dv/unit/$*/files.f \
	  -Mdir $(dir $@)obj -o ../tb > $(dir $@)build.log 2>&1 || (tail -n 20 $(dir $@)build.log; exit 1)

$(COV_BUILD)/unit/%.result:
	@mkdir -p $(COV_BUILD)/unit/$*
	@rm -f $(COV_BUILD)/unit/$*.dat
	@if ! $(MAKE) --no-print-directory $(COV_BUILD)/unit/$*/tb; then \
	  echo "coverage: unit $* FAIL (build)"; echo FAIL > $@; exit 0; fi; \
	$(COV_BUILD)/unit/$*/tb +SEED=$(SEED) +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(COV_BUILD)/unit/$*.dat > $(COV_BUILD)/unit/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' $(COV_BUILD)/unit/$*.log && \
	  [ -s $(COV_BUILD)/unit/$*.dat ]; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "coverage: unit $* $$(cat $@) ($$(grep -E '^[0-9]+ passed, [0-9]+ failed' \
	  $(COV_BUILD)/unit/$*.log | tail -n 1))"

coverage-runs: $(COV_TOP_RESULTS) $(COV_UNIT_RESULTS)

# Merge the data, apply the exclusions and report
coverage-report:
	@rm -f $(COV_BUILD)/merged.dat
	@data=$$(ls $(COV_BUILD)/run/*.dat $(COV_BUILD)/unit/*.dat 2>/dev/null); \
	if [ -n "$$data" ]; then verilator_coverage --write $(COV_BUILD)/merged.dat $$data \
	  > $(COV_BUILD)/merge.log 2>&1 || cat $(COV_BUILD)/merge.log; fi
	@rm -rf $(COV_BUILD)/annotated
	@if [ -s $(COV_BUILD)/merged.dat ]; then verilator_coverage --annotate $(COV_BUILD)/annotated \
	  --annotate-points $(COV_BUILD)/merged.dat > $(COV_BUILD)/annotate.log 2>&1 || true; fi
	@python3 dv/scripts/coverage_report.py $(COV_BUILD)/merged.dat $(COV_EXCLUSIONS) \
	  $(COV_TARGET) rtl > $(COV_BUILD)/report.txt 2>&1; echo $$? > $(COV_BUILD)/report.status
	@cat $(COV_BUILD)/report.txt

# Every run in parallel, then the report and one summary line
coverage:
	@rm -rf $(COV_BUILD)/run $(COV_BUILD)/unit/*.result $(COV_BUILD)/unit/*.dat
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) top-programs
	@$(MAKE) --no-print-directory $(call sub_jobs,$(COV_JOBS)) -k \
	  $(addprefix $(COV_BUILD)/run/,$(addsuffix .result,$(call top_longest_first,$(COV_TESTS)))) \
	  $(COV_UNIT_RESULTS) || true
	@$(MAKE) --no-print-directory coverage-report
	@$(MAKE) --no-print-directory coverage-summary

# Runs that fail for a reason in the README's known issues. Whatever coverage
# data they write still counts, and their failure is printed apart.
COV_KNOWN_ISSUES :=

coverage-summary:
	@passed=0; failed=0; known=0; \
	echo "coverage runs:"; \
	for test in $(COV_TESTS); do \
	  result=$$(cat $(COV_BUILD)/run/$$test.result 2>/dev/null || echo FAIL); \
	  note=""; \
	  case " $(COV_KNOWN_ISSUES) " in *" $$test "*) note=" (known issue)";; esac; \
	  printf "  %-26s %s%s\n" $$test $$result "$$note"; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  elif [ -n "$$note" ]; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "coverage: $$known known issues failed, as the README lists"; \
	for unit in $(COV_UNITS); do \
	  result=$$(cat $(COV_BUILD)/unit/$$unit.result 2>/dev/null || echo FAIL); \
	  printf "  unit %-21s %s\n" $$unit $$result; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	if [ "$$(cat $(COV_BUILD)/report.status 2>/dev/null)" = 0 ]; then passed=$$((passed + 1)); \
	else echo "coverage report failed"; failed=$$((failed + 1)); fi; \
	echo "logs in $(COV_BUILD)"; \
	echo "coverage: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
