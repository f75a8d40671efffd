# Race sweep of checks against recovery flushes

# Redundant-mode runs with a patched fetch word or an injected divergence,
# each repeated on RACE_SEEDS with the watchdog off
RACE_SEEDS ?= 1 2 3 4 5 6 7 8
RACE_BASES ?= $(filter-out patch_pairops,$(TOP_PATCH)) $(TOP_ADDRESS) \
              diverge_pair_amo diverge_pair_lrsc diverge_pair_device diverge_store_release \
              diverge_lsu diverge_persistent diverge_store_pairs diverge_switch \
              diverge_switch_parked diverge_drain diverge_drain_persistent diverge_switch_escape \
              diverge_mode_after_2 diverge_mode_after_5 diverge_mode_after_8

# Drop the cover points and meetings that a base run requires, because another
# seed moves them without a fault
race_args = $(filter-out +EXPECT_COVER=% +EXPECT_MEET=% +DIVERGE_IN_SWITCH,$(TOP_ARGS_$(1))) +WATCHDOG=0

RACE_TESTS := $(foreach base,$(RACE_BASES),$(addprefix race_$(base)_s,$(RACE_SEEDS)))

$(foreach base,$(RACE_BASES),$(foreach seed,$(RACE_SEEDS),$(eval \
  TOP_PROGRAM_race_$(base)_s$(seed) = $$(call top_program,$(base)))))
$(foreach base,$(RACE_BASES),$(foreach seed,$(RACE_SEEDS),$(eval \
  TOP_SEED_race_$(base)_s$(seed) := $(seed))))
$(foreach base,$(RACE_BASES),$(foreach seed,$(RACE_SEEDS),$(eval \
  TOP_ARGS_race_$(base)_s$(seed) = $$(call race_args,$(base)))))

# Programs whose sites start RACE_PAD words into their fetch block
RACE_PADS ?= 0 1 2 3
RACE_PROGRAMS := $(addprefix race_pairops_p,$(RACE_PADS))
.PRECIOUS: $(TOP_BUILD)/prog/race_pairops_p%.elf

$(TOP_BUILD)/prog/race_pairops_p%.elf: $(TOP_CASES)/race_pairops.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DRACE_PAD=$* $(TOP_CASES)/crt0.S $< -o $@

race-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(RACE_PROGRAMS)))

# Address of a symbol plus a byte offset: program, symbol, offset
race_address = $$(printf %x $$((0x$(call top_symbol,$(1),$(2)) + $(3))))

# Patch points as name:site:offset:word. Each word is the other copy's
# instruction: addi t2, t2, 1, or the site's instruction with another offset,
# register, CSR, operation or size.
RACE_ADDI := 00138393
RACE_POINTS := \
  device_store_addi:site_device_store:0:$(RACE_ADDI) \
  device_store_offset:site_device_store:0:0524b823 \
  device_store_data:site_device_store:0:0544b423 \
  device_load_addi:site_device_load:0:$(RACE_ADDI) \
  device_load_offset:site_device_load:0:0184b983 \
  device_load_dest:site_device_load:0:0104ba03 \
  amo_addi:site_amo:0:$(RACE_ADDI) \
  amo_source:site_amo:0:0144b9af \
  amo_dest:site_amo:0:0124ba2f \
  amo_or:site_amo:0:4124b9af \
  lr_addi:site_lr:0:$(RACE_ADDI) \
  lr_dest:site_lr:0:1004b32f \
  lr_word:site_lr:0:1004a2af \
  sc_addi:site_sc:0:$(RACE_ADDI) \
  sc_source:site_sc:0:1944b9af \
  sc_dest:site_sc:0:1924ba2f \
  csr_write_addi:site_csr_write:0:$(RACE_ADDI) \
  csr_write_source:site_csr_write:0:341a1073 \
  csr_write_number:site_csr_write:0:343a9073 \
  csr_read_addi:site_csr_read:0:$(RACE_ADDI) \
  csr_read_number:site_csr_read:0:34302b73 \
  csr_read_dest:site_csr_read:0:34102a73 \
  counter_number:site_counter:0:b0002bf3 \
  fence_addi:site_fence:0:$(RACE_ADDI) \
  fence_order:site_fence:0:0110000f \
  fence_i_addi:site_fence_i:0:$(RACE_ADDI) \
  fence_i_fence:site_fence_i:0:0ff0000f \
  ecall_addi:site_ecall:0:$(RACE_ADDI) \
  ecall_ebreak:site_ecall:0:00100073 \
  store_addi:site_store:0:$(RACE_ADDI) \
  store_offset:site_store:0:0124b823 \
  store_data:site_store:0:0144b423 \
  load_addi:site_load:0:$(RACE_ADDI) \
  load_offset:site_load:0:0104b983 \
  load_dest:site_load:0:0084ba03

# The word before and after each pair operation, replaced by the addi
RACE_NEAR_SITES := device_store device_load amo lr sc csr_write csr_read fence fence_i ecall
RACE_POINTS += $(foreach site,$(RACE_NEAR_SITES),$(site)_before:site_$(site):-4:$(RACE_ADDI) \
                 $(site)_after:site_$(site):4:$(RACE_ADDI))

# Runs race_<point>_t<thread>_p<pad>_s<seed>. The injections below take the
# same seeds.
RACE_PATCH_SEEDS ?= 1 2
RACE_THREADS := 0 1
race_field = $(word $(2),$(subst :, ,$(1)))
race_patch_args = $(TOP_PATCH_ARGS) +WATCHDOG=0 \
  +IFETCH_PATCH=$(2):$(call race_address,race_pairops_p$(3),$(call race_field,$(1),2),$(call race_field,$(1),3)):$(call race_field,$(1),4):once

define race_patch_run
RACE_PATCH_TESTS += race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4)
TOP_PROGRAM_race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4) := race_pairops_p$(3)
TOP_SEED_race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4) := $(4)
TOP_ARGS_race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4) = $$(call race_patch_args,$(1),$(2),$(3))
endef

RACE_PATCH_TESTS :=
$(foreach point,$(RACE_POINTS),$(foreach thread,$(RACE_THREADS),$(foreach pad,$(RACE_PADS), \
  $(foreach seed,$(RACE_PATCH_SEEDS),$(eval $(call race_patch_run,$(point),$(thread),$(pad),$(seed)))))))

# Injected divergences as name:unit:symbol:arguments, flipping an operand of
# a pair operation, a plain load result or store data, or the base address of
# a device access so that one copy reads ordinary memory
RACE_INJECTIONS := \
  operand_device_store:alu:operand_device_store: \
  operand_amo:alu:operand_amo: \
  operand_sc:alu:operand_sc: \
  operand_csr:alu:operand_csr: \
  operand_store:alu:operand_store: \
  load_result:lsu:site_load: \
  store_data:storedata:site_store: \
  device_load_address:address:site_device_load:+DIVERGE_MASK=$(TOP_ADDRESS_MASK)+SYNDROME_CLEAR=f200 \
  device_store_address:address:site_device_store:+DIVERGE_MASK=$(TOP_ADDRESS_MASK)+SYNDROME_CLEAR=f200
race_inject_args = $(TOP_MODE_LIMIT) +RESTART_BOUND +WATCHDOG=0 \
  +DIVERGE=$(call race_field,$(1),2):$(2) +DIVERGE_PC=$(call top_symbol,race_pairops_p$(3),$(call race_field,$(1),3)) \
  $(subst +, +,$(call race_field,$(1),4))

define race_inject_run
RACE_INJECT_TESTS += race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4)
TOP_PROGRAM_race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4) := race_pairops_p$(3)
TOP_SEED_race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4) := $(4)
TOP_ARGS_race_$(call race_field,$(1),1)_t$(2)_p$(3)_s$(4) = $$(call race_inject_args,$(1),$(2),$(3))
endef

RACE_INJECT_TESTS :=
$(foreach point,$(RACE_INJECTIONS),$(foreach thread,$(RACE_THREADS),$(foreach pad,$(RACE_PADS), \
  $(foreach seed,$(RACE_PATCH_SEEDS),$(eval $(call race_inject_run,$(point),$(thread),$(pad),$(seed)))))))

# Switches to split mode written 0 to 11 cycles after an operand of a pair
# operation or plain store is flipped. The drain flush may remove the pair
# before its compare, so these runs take no restart bound.
RACE_SWITCH_STEPS ?= 0 1 2 3 4 5 6 7 8 9 10 11
RACE_SWITCH_POINTS := operand_device_store operand_amo operand_sc operand_csr operand_store
race_switch_args = $(filter-out +RESTART_BOUND,$(call race_inject_args,$(1),$(2),$(3))) \
  +MODE_AFTER_INJECTION=$(4):2

define race_switch_run
RACE_SWITCH_TESTS += race_switch_$(1)_$(2)_t$(3)_p$(4)
TOP_PROGRAM_race_switch_$(1)_$(2)_t$(3)_p$(4) := race_pairops_p$(4)
TOP_ARGS_race_switch_$(1)_$(2)_t$(3)_p$(4) = $$(call race_switch_args,$(filter $(1):%,$(RACE_INJECTIONS)),$(3),$(4),$(2))
endef

RACE_SWITCH_TESTS :=
$(foreach point,$(RACE_SWITCH_POINTS),$(foreach step,$(RACE_SWITCH_STEPS),$(foreach thread,$(RACE_THREADS), \
  $(foreach pad,0 3,$(eval $(call race_switch_run,$(point),$(step),$(thread),$(pad)))))))

# Run a list of tests and list the failures: name, tests
define race_summary
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(2)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) top-programs race-programs
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(2))) || true
	@passed=0; failed=0; \
	echo "$(1) summary:"; \
	for test in $(2); do \
	  result=$$(cat $(TOP_BUILD)/run/$$test.result 2>/dev/null || echo FAIL); \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); \
	    printf "  %-48s %s\n" $$test $$result; fi; \
	done; \
	echo "$(1): $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

.PHONY: race-sweep race-patch race-inject race-switch race-programs

race-sweep:
	$(call race_summary,race sweep,$(RACE_TESTS))

race-patch:
	$(call race_summary,race patch,$(RACE_PATCH_TESTS))

race-inject:
	$(call race_summary,race inject,$(RACE_INJECT_TESTS))

race-switch:
	$(call race_summary,race switch,$(RACE_SWITCH_TESTS))
