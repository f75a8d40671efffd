# Upset injection campaign and recovery bound

UPSET_BUILD ?= $(BUILD)/upsets
UPSET_MAKEFILE := $(firstword $(MAKEFILE_LIST))
UPSET_TARGETS ?= map,freelist,rob,iq
UPSET_JOBS ?= $(TOP_JOBS)
UPSET_MAX_CYCLES ?= 2000000

# The unit checkers are left out because an upset breaks the invariants they
# assert until the core has recovered. The scoreboard still checks every
# retirement. The rename hold checker stays in, because it reads only
# pipeline and port signals, and these runs are the ones that raise rename
# errors. The testbench file list holds the injector, which stays idle
# without +UPSETS.
UPSET_CHECKER_FILES := dv/assert/bsm_rename_hold_checker.sv
UPSET_SIM_FILES := -f $(TOP_RTL_FILES) $(UPSET_CHECKER_FILES) -f $(TOP_TB_FILES)

# CI sample
UPSET_CI_COUNT ?= 60
UPSET_CI_RUNS ?= 4
UPSET_CI_PROGRAM ?= smt_matmul_listwalk
UPSET_CI_GAP ?= 2800

# Watchdog of a sample attempt, about four times its passing length (49,000
# cycles), so that a hung attempt ends in minutes
UPSET_CI_MAX_CYCLES ?= 200000

# Full campaign
UPSET_COUNT ?= 2000
UPSET_PER_RUN ?= 100
UPSET_PROGRAM ?= smt_sort_crc
UPSET_GAP ?= 1400
UPSET_PERCENT ?= 99

# Recovery bound with every fetch missing
UPSET_BOUND_PROGRAM ?= smt_matmul_listwalk
UPSET_BOUND_COUNT ?= 20
UPSET_BOUND_GAP ?= 2000
UPSET_BOUND_TARGETS ?= freelist,rob,iq
UPSET_BOUND_ARGS ?= +IMISS=1000

# Mode of the runs. In redundant mode the testbench switches at cycle 40 and
# hart 0's program runs as a pair to the end.
UPSET_MODE ?= split
UPSET_REDUNDANT_ARGS := +T1_VECTOR=80400000 +MODE_WRITES=40:3 +HARTS=1
UPSET_MODE_ARGS := $(if $(filter redundant,$(UPSET_MODE)),$(UPSET_REDUNDANT_ARGS))

UPSET_FULL_RUNS := $(shell echo $$(( ($(UPSET_COUNT) + $(UPSET_PER_RUN) - 1) / $(UPSET_PER_RUN) )))
UPSET_CI_SEEDS := $(shell seq 1 $(UPSET_CI_RUNS))
UPSET_FULL_SEEDS := $(shell seq 1 $(UPSET_FULL_RUNS))

.PHONY: test-upsets upsets upset-programs

upset-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(sort $(UPSET_CI_PROGRAM) \
    $(UPSET_PROGRAM) $(UPSET_BOUND_PROGRAM))))

# One run: name, seed, program, upsets, gap, targets, extra arguments, least
# number of recoveries, and the watchdog if not UPSET_MAX_CYCLES. A program
# that ends before its last upset is run again
# with the upsets still to inject and a new upset seed, up to UPSET_ATTEMPTS
# times, and the attempts are added up. The result file holds PASS or FAIL,
# the summed summary lines and the misses, and is written last.
UPSET_ATTEMPTS ?= 8

define upset_run
	@mkdir -p $(dir $@)
	@rm -f $(basename $@).*.log
	@field() { echo "$$2" | sed -n "s/.* $$1 \([0-9]*\).*/\1/p"; }; \
	remaining=$(4); attempt=1; verdict=PASS; logs=""; \
	while [ $$remaining -gt 0 ] && [ $$attempt -le $(UPSET_ATTEMPTS) ]; do \
	  log=$(basename $@).$$attempt.log; logs="$$logs $$log"; \
	  upset_seed=$$(( $(2) + 1000 * (attempt - 1) )); \
	  echo "upsets: run $(1) seed $(2) attempt $$attempt, $$remaining upsets in $(3)"; \
	  $(SIM) $(call SIM_CACHE,$(TOP_CACHE)) $(UPSET_SIM_FILES) $(SIM_TOP) bsm_tb_top $(SIM_SEED) $(2) \
	    +IMAGE=$(TOP_BUILD)/prog/$(3).hex +SEED=$(2) +MAX_CYCLES=$(or $(9),$(UPSET_MAX_CYCLES)) \
	    +ALLOW_FAULT_EVENTS +UPSETS=$$remaining +UPSET_SEED=$$upset_seed +UPSET_GAP=$(5) \
	    +UPSET_TARGETS=$(6) $(7) $(UPSET_MODE_ARGS) $(TOP_FETCH_ARGS) > $$log 2>&1; \
	  status=$$?; \
	  result=$$(grep -m1 '^upset result:' $$log); \
	  bound=$$(grep -m1 '^recovery bound:' $$log); \
	  injected=$$(field injected "$$result"); \
	  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$log || verdict=FAIL; \
	  [ -n "$$result" ] && [ -n "$$bound" ] || verdict=FAIL; \
	  [ "$$(field failed "$$result")" = 0 ] && [ "$$(field unattributed "$$result")" = 0 ] || verdict=FAIL; \
	  echo "$$bound" | grep -q ' 0 over, 0 without restart' || verdict=FAIL; \
	  [ $${injected:-0} -gt 0 ] || verdict=FAIL; \
	  [ $$verdict = PASS ] || break; \
	  remaining=$$(( remaining - injected )); attempt=$$((attempt + 1)); \
	done; \
	[ $$remaining -eq 0 ] || verdict=FAIL; \
	cat $$logs | awk -v planned=$(4) ' \
	  /^upset result:/ { for (i = 3; i < NF; i += 2) sum[$$i] += $$(i + 1) } \
	  /^recovery bound:/ { recoveries += $$3; over += $$23; missing += $$25; \
	    if ($$8 > first) first = $$8; if ($$15 > later) later = $$15; \
	    if ($$19 > flush) flush = $$19; bound = $$22 + 0 } \
	  END { printf "upset result: requested %d injected %d skipped %d detected %d masked %d latent %d failed %d unattributed %d\n", \
	      planned, sum["injected"], sum["skipped"], sum["detected"], sum["masked"], sum["latent"], \
	      sum["failed"], sum["unattributed"]; \
	    printf "recovery bound: %d recoveries, worst first restart %d cycles, worst restart of a thread %d cycles, worst flush %d cycles, bound %d, %d over, %d without restart\n", \
	      recoveries, first, later, flush, bound, over, missing }' > $@.sum; \
	recoveries=$$(sed -n 's/^recovery bound: \([0-9]*\) .*/\1/p' $@.sum); \
	[ $${recoveries:-0} -ge $(8) ] || verdict=FAIL; \
	{ echo $$verdict; cat $@.sum; cat $$logs | awk ' \
	    /^upset target / { name = $$3; sub(":", "", name); order[name] = 1; \
	      for (i = 4; i < NF; i += 2) sum[name, $$i] += $$(i + 1) } \
	    END { for (name in order) printf "upset target %s: injected %d detected %d masked %d latent %d failed %d\n", \
	      name, sum[name, "injected"], sum[name, "detected"], sum[name, "masked"], \
	      sum[name, "latent"], sum[name, "failed"] }' | sort; \
	  cat $$logs | grep '^upset miss:' | sed 's/^upset miss: /$(1) seed $(2): /'; } > $@.tmp; \
	rm -f $@.sum; mv $@.tmp $@; \
	echo "upsets: done $(1) seed $(2) $$verdict ($$(sed -n 's/^upset result: //p' $@), $$(echo $$logs | wc -w) attempts)"
endef

$(UPSET_BUILD)/ci/run_%.result: | upset-programs
	$(call upset_run,ci,$*,$(UPSET_CI_PROGRAM),$$(( ($(UPSET_CI_COUNT) + $(UPSET_CI_RUNS) - $*) / $(UPSET_CI_RUNS) )),$(UPSET_CI_GAP),$(UPSET_TARGETS),,0,$(UPSET_CI_MAX_CYCLES))

$(UPSET_BUILD)/full/run_%.result: | upset-programs
	$(call upset_run,full,$*,$(UPSET_PROGRAM),$$(( ($(UPSET_COUNT) + $(UPSET_FULL_RUNS) - $*) / $(UPSET_FULL_RUNS) )),$(UPSET_GAP),$(UPSET_TARGETS),,0)

$(UPSET_BUILD)/%/bound.result: | upset-programs
	$(call upset_run,bound,1,$(UPSET_BOUND_PROGRAM),$(UPSET_BOUND_COUNT),$(UPSET_BOUND_GAP),$(UPSET_BOUND_TARGETS),$(UPSET_BOUND_ARGS),1)

# Add up the runs of one campaign (folder, runs) and write the figure and the
# number injected. A run that failed with no failed upset of its own counts as
# one failed upset among those it injected. A run that injected nothing is
# left out of the figure and written to the broken count.
define upset_summary
	@injected=0; lost=0; detected=0; masked=0; latent=0; recoveries=0; worst=0; worst_thread=0; \
	broken=0; \
	field() { echo "$$2" | sed -n "s/.* $$1 \([0-9]*\).*/\1/p"; }; \
	for run in $(2); do \
	  file=$(1)/$$run.result; \
	  verdict=$$(head -n 1 $$file 2>/dev/null); \
	  line=$$(sed -n 2p $$file 2>/dev/null); \
	  bound=$$(sed -n 3p $$file 2>/dev/null); \
	  printf "  %-10s %-4s %s\n" $$run "$${verdict:-FAIL}" "$${line#upset result: }"; \
	  run_lost=$$(( $$(field failed "$$line") + $$(field unattributed "$$line") + 0 )); \
	  run_injected=$$(( $$(field injected "$$line") + 0 )); \
	  if [ "$$verdict" != PASS ] && [ $$run_lost -eq 0 ] && [ $$run_injected -gt 0 ]; then \
	    echo "  $$run failed with no upset to blame, see $(1)/$$run.*.log"; run_lost=1; fi; \
	  if [ "$$verdict" != PASS ] && [ $$run_injected -eq 0 ]; then \
	    echo "  $$run injected no upset, see $(1)/$$run.*.log"; broken=$$((broken + 1)); fi; \
	  injected=$$((injected + $$(field injected "$$line") + 0)); \
	  detected=$$((detected + $$(field detected "$$line") + 0)); \
	  masked=$$((masked + $$(field masked "$$line") + 0)); \
	  latent=$$((latent + $$(field latent "$$line") + 0)); \
	  lost=$$((lost + run_lost)); \
	  run_recoveries=$$(echo "$$bound" | sed -n 's/^recovery bound: \([0-9]*\) .*/\1/p'); \
	  run_worst=$$(echo "$$bound" | sed -n 's/.*worst first restart \([0-9]*\) .*/\1/p'); \
	  run_thread=$$(echo "$$bound" | sed -n 's/.*worst restart of a thread \([0-9]*\) .*/\1/p'); \
	  recoveries=$$((recoveries + $${run_recoveries:-0})); \
	  [ $${run_worst:-0} -gt $$worst ] && worst=$$run_worst; \
	  [ $${run_thread:-0} -gt $$worst_thread ] && worst_thread=$$run_thread; \
	done; \
	misses=$$(cat $(addprefix $(1)/,$(addsuffix .result,$(2))) 2>/dev/null | grep ' seed [0-9]*: '); \
	echo "miss list (run, target, location, bit, cycle, outcome):"; \
	if [ -n "$$misses" ]; then echo "$$misses" | sed 's/^/  /'; else echo "  none"; fi; \
	echo "recovery bound: $$recoveries recoveries, worst $$worst cycles from detection to the first restart fetch ($$worst_thread to the restart of the later thread)"; \
	cat $(addprefix $(1)/,$(addsuffix .result,$(2))) 2>/dev/null | awk ' \
	  /^upset target / { name = $$3; sub(":", "", name); order[name] = 1; \
	    for (i = 4; i < NF; i += 2) sum[name, $$i] += $$(i + 1) } \
	  END { for (name in order) printf "  %-10s injected %5d  detected %5d  masked %5d  latent %3d  failed %3d\n", \
	    name, sum[name, "injected"], sum[name, "detected"], sum[name, "masked"], \
	    sum[name, "latent"], sum[name, "failed"] }' | sort; \
	echo "upset totals: $$injected injected, $$detected detected, $$masked masked, $$latent latent, $$lost failed"; \
	echo $$injected > $(1)/injected; echo $$broken > $(1)/broken; \
	awk -v lost=$$lost -v all=$$injected 'BEGIN { \
	  figure = all == 0 ? 0 : 100 * (all - lost) / all; \
	  printf "upset figure: %.2f%% of %d upsets ended with state matching the reference\n", figure, all; \
	  printf "%.2f\n", figure > "$(1)/figure" }'; \
	echo "logs in $(1)"
endef

# Small sample for CI. The bound run, two and a half times as long as a
# sample run, starts first.
test-upsets:
	@rm -rf $(UPSET_BUILD)/ci
	@$(MAKE) -f $(UPSET_MAKEFILE) --no-print-directory upset-programs
	@$(MAKE) -f $(UPSET_MAKEFILE) --no-print-directory $(call sub_jobs,$(UPSET_JOBS)) -k \
	  $(addprefix $(UPSET_BUILD)/ci/,$(addsuffix .result,bound $(addprefix run_,$(UPSET_CI_SEEDS)))) \
	  || true
	@echo "upset sample:"
	$(call upset_summary,$(UPSET_BUILD)/ci,$(addprefix run_,$(UPSET_CI_SEEDS)) bound)
	@passed=0; failed=0; \
	for run in $(addprefix run_,$(UPSET_CI_SEEDS)) bound; do \
	  if [ "$$(head -n 1 $(UPSET_BUILD)/ci/$$run.result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "upsets: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Full campaign, which passes on the target figure
upsets:
	@rm -rf $(UPSET_BUILD)/full
	@$(MAKE) -f $(UPSET_MAKEFILE) --no-print-directory upset-programs
	@$(MAKE) -f $(UPSET_MAKEFILE) --no-print-directory $(call sub_jobs,$(UPSET_JOBS)) -k \
	  $(addprefix $(UPSET_BUILD)/full/,$(addsuffix .result,$(addprefix run_,$(UPSET_FULL_SEEDS)) \
	  bound)) || true
	@echo "upset campaign:"
	$(call upset_summary,$(UPSET_BUILD)/full,$(addprefix run_,$(UPSET_FULL_SEEDS)) bound)
	@figure=$$(cat $(UPSET_BUILD)/full/figure); \
	injected=$$(cat $(UPSET_BUILD)/full/injected); \
	broken=$$(cat $(UPSET_BUILD)/full/broken); \
	bound=$$(head -n 1 $(UPSET_BUILD)/full/bound.result 2>/dev/null); \
	if awk -v f=$$figure -v t=$(UPSET_PERCENT) 'BEGIN { exit !(f >= t) }' && \
	   [ "$$bound" = PASS ] && [ $$injected -ge $(UPSET_COUNT) ] && [ $$broken -eq 0 ]; then \
	  echo "upsets: 1 passed, 0 failed"; \
	else \
	  echo "upsets: figure $$figure% against $(UPSET_PERCENT)%, $$injected of at least $(UPSET_COUNT) injected, $$broken runs with no upset, bound run $${bound:-missing}"; \
	  echo "upsets: 0 passed, 1 failed"; exit 1; \
	fi
