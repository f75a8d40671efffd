# Reference model against Spike

SPIKE_VENV     ?= $(BUILD)/spike-venv
SPIKE          ?= $(SPIKE_VENV)/bin/spike
SPIKE_BUILD    := $(BUILD)/spike
SPIKE_JOBS     ?= $(CORES)

# Streams, each a program and the hart that runs it. The model's own test
# programs, most directed programs and the kernels run on hart 0. The other
# programs run both harts, and each hart's stream is checked alone, because
# their memory is disjoint. dv/README.rst gives the reason for each program that is
# left out.
SPIKE_OWN      := ref_alu ref_mem ref_trap
SPIKE_DIRECTED := isa csr exceptions atomics store_amo wide flush_branches flush_trap flush_cross_amo \
                  flush_rob_cap
SPIKE_SINGLE   := $(filter-out flush_cross_amo flush_rob_cap,$(SPIKE_DIRECTED)) $(TOP_KERNELS)
SPIKE_DUAL     := flush_cross_amo flush_rob_cap $(addprefix smt_,$(TOP_PAIRS)) $(TOP_RANDOM)
SPIKE_HART0    := $(SPIKE_OWN) $(SPIKE_SINGLE) $(SPIKE_DUAL)
SPIKE_STREAMS  := $(addsuffix .hart0,$(SPIKE_HART0)) $(addsuffix .hart1,$(SPIKE_DUAL))

.PHONY: spike-runs

# Spike variants of the top-level programs. Each is linked from the same
# sources with the device registers as a preset data section at the device
# base, and its image outside that section must equal the top-level image.
SPIKE_DEVICE := dv/tests/spike_device.S
SPIKE_LINK := -Wl,--section-start=.spike_device=0x10000000

define spike_link
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(SPIKE_LINK) $(TOP_CASES)/crt0.S $(1) $(SPIKE_DEVICE) -o $@
	@$(TOP_OBJCOPY) -O verilog -R .spike_device $@ $@.image
	@$(TOP_OBJCOPY) -O verilog $(TOP_BUILD)/prog/$(notdir $@) $@.top
	@cmp -s $@.image $@.top || (echo "spike: $@ differs from the top-level image"; rm -f $@; exit 1)
	@rm -f $@.image $@.top
endef

SPIKE_STARTUP := $(TOP_STARTUP) $(SPIKE_DEVICE)

$(addprefix $(SPIKE_BUILD)/prog/,$(addsuffix .elf,$(SPIKE_DIRECTED))): $(SPIKE_BUILD)/prog/%.elf: \
    $(TOP_CASES)/%.S $(TOP_BUILD)/prog/%.elf $(SPIKE_STARTUP)
	$(call spike_link,$<)

$(addprefix $(SPIKE_BUILD)/prog/,$(addsuffix .elf,$(TOP_KERNELS))): $(SPIKE_BUILD)/prog/%.elf: \
    $(TOP_BUILD)/obj/%_hart0.o $(TOP_BUILD)/prog/%.elf $(SPIKE_STARTUP)
	$(call spike_link,$<)

$(SPIKE_BUILD)/prog/smt_sort_crc.elf: $(TOP_BUILD)/obj/sort_hart0.o $(TOP_BUILD)/obj/crc_hart1.o \
    $(TOP_BUILD)/prog/smt_sort_crc.elf $(SPIKE_STARTUP)
	$(call spike_link,$(filter %.o,$^))

$(SPIKE_BUILD)/prog/smt_matmul_listwalk.elf: $(TOP_BUILD)/obj/matmul_hart0.o \
    $(TOP_BUILD)/obj/listwalk_hart1.o $(TOP_BUILD)/prog/smt_matmul_listwalk.elf $(SPIKE_STARTUP)
	$(call spike_link,$(filter %.o,$^))

$(SPIKE_BUILD)/prog/random_%.elf: $(TOP_BUILD)/gen/random_%.S $(TOP_BUILD)/prog/random_%.elf \
    $(SPIKE_STARTUP)
	$(call spike_link,$<)

# Keep the generated random sources, which the variants link again, and the
# top-level images that they are compared with
.SECONDARY: $(addprefix $(TOP_BUILD)/gen/,$(addsuffix .S,$(TOP_RANDOM))) \
            $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(TOP_RANDOM)))

# The model's own test programs, linked alone at the RAM base
$(addprefix $(SPIKE_BUILD)/prog/,$(addsuffix .elf,$(SPIKE_OWN))): $(SPIKE_BUILD)/prog/%.elf: \
    $(TOP_CASES)/%.S
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_ARCH) -nostdlib -nostartfiles -Wl,-Ttext=0x80000000 -Wl,-N -Wl,--no-relax \
	  $< -o $@

# One stream. The result file holds PASS or FAIL and is written last.
define spike_stream
	@mkdir -p $(dir $@)
	@log=$(SPIKE_BUILD)/run/$*.hart$(1).log; \
	if SPIKE=$(SPIKE) WORK=$(SPIKE_BUILD)/run bash dv/scripts/spike_check.sh $< $(1) > $$log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	grep '^spike_check: .*\(match\|differs\|failed\|status\|errors\|reach\)' $$log || tail -n 5 $$log
endef

SPIKE_CHECKER := dv/scripts/spike_check.sh dv/tb/bsm_ref_pkg.sv dv/tb/bsm_ref_run.sv

$(addprefix $(SPIKE_BUILD)/run/,$(addsuffix .hart0.result,$(SPIKE_HART0))): \
    $(SPIKE_BUILD)/run/%.hart0.result: $(SPIKE_BUILD)/prog/%.elf $(SPIKE_CHECKER)
	$(call spike_stream,0)

$(addprefix $(SPIKE_BUILD)/run/,$(addsuffix .hart1.result,$(SPIKE_DUAL))): \
    $(SPIKE_BUILD)/run/%.hart1.result: $(SPIKE_BUILD)/prog/%.elf $(SPIKE_CHECKER)
	$(call spike_stream,1)

spike-runs: $(addprefix $(SPIKE_BUILD)/run/,$(addsuffix .result,$(SPIKE_STREAMS)))

# Every stream, then a summary
spike-check:
	@rm -f $(addprefix $(SPIKE_BUILD)/run/,$(addsuffix .result,$(SPIKE_STREAMS)))
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(call sub_jobs,$(SPIKE_JOBS)) -k spike-runs || true; \
	passed=0; failed=0; \
	for stream in $(SPIKE_STREAMS); do \
	  result=$$(cat $(SPIKE_BUILD)/run/$$stream.result 2>/dev/null || echo FAIL); \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "spike: $$stream failed, see $$stream.log"; fi; \
	done; \
	echo "spike: $(words $(SPIKE_STREAMS)) streams in $$(($$(date +%s) - start)) s"; \
	echo "spike: logs in $(SPIKE_BUILD)/run"; \
	echo "spike: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
