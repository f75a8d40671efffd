# Top-level testbench, programs and runs

RISCV_PREFIX ?= riscv64-unknown-elf-
BUILD ?= build
TOP_BUILD ?= $(BUILD)/top
TOP_RTL_FILES ?= rtl/bsm_core.f
TOP_ASSERT_FILES ?= $(sort $(wildcard dv/assert/bsm_*_checker.sv))
TOP_TB_FILES ?= dv/tb/bsm_tb.f
TOP_JOBS ?= $(CORES)
TOP_SEEDS ?= 1 2 3 4 5 6 7 8 9 10 11 12
TOP_RANDOM_LENGTH ?= 1500
TOP_SMOKE ?= isa

# Fetch model arguments of every run. +IFETCH_OOO returns responses in any
# order, as the fetch port allows. TOP_FETCH_ARGS= runs the in-order model.
TOP_FETCH_ARGS ?= +IFETCH_OOO

TOP_CC := $(RISCV_PREFIX)gcc
TOP_OBJCOPY := $(RISCV_PREFIX)objcopy
TOP_CASES := dv/tests/cases
TOP_ARCH := -march=rv64ima_zicsr_zifencei -mabi=lp64
TOP_CFLAGS := $(TOP_ARCH) -mcmodel=medany -O2 -ffreestanding -fno-builtin \
              -fno-tree-loop-distribute-patterns -I$(TOP_CASES)
TOP_LDFLAGS := $(TOP_ARCH) -nostdlib -T dv/tests/link.ld -I$(TOP_CASES)
TOP_STARTUP := $(TOP_CASES)/crt0.S $(TOP_CASES)/bsm_test.h dv/tests/link.ld

# Programs
TOP_KERNELS := sort crc matmul listwalk
TOP_DIRECTED := isa exceptions interrupts csr privilege atomics store_amo irq_amo device wide \
                store_error
TOP_PAIRS := sort_crc matmul_listwalk
TOP_RANDOM := $(addprefix random_,$(TOP_SEEDS))

# Flush races and memory ordering between the harts
TOP_FLUSH := flush_branches flush_trap flush_cross_amo flush_rob_cap
TOP_SHARED := shared_mp shared_corr shared_lrsc
TOP_DIRECTED += $(TOP_FLUSH) $(TOP_SHARED)

# Runs, each a program with its own settings
TOP_TESTS := $(TOP_DIRECTED) $(TOP_KERNELS) $(addprefix smt_,$(TOP_PAIRS)) interrupts_hart1 \
             store_amo_stall sort_stall reset_sort reset_random apb_isa initstate_isa \
             initstate_sort $(TOP_RANDOM)

TOP_PROGRAM_store_amo_stall := store_amo
TOP_PROGRAM_sort_stall := sort
TOP_PROGRAM_reset_sort := sort
TOP_PROGRAM_reset_random := random_1
TOP_PROGRAM_apb_isa := isa
TOP_PROGRAM_initstate_isa := isa
TOP_PROGRAM_initstate_sort := sort

TOP_ARGS_store_error := +EXPECT_STORE_ERROR
TOP_ARGS_interrupts := +MAX_CYCLES=400000
TOP_ARGS_interrupts_hart1 := +MAX_CYCLES=400000
TOP_ARGS_irq_amo := +DMISS=1000
TOP_ARGS_wide := +EXPECT_TRIPLE=100
TOP_ARGS_store_amo_stall := +DBACKPRESSURE=600 +DMISS=300
TOP_ARGS_sort_stall := +IBACKPRESSURE=300 +IMISS=100 +DBACKPRESSURE=300 +DMISS=200 \
                       +MAX_CYCLES=600000
TOP_ARGS_reset_sort := +RESET_AT=3000
TOP_ARGS_reset_random := +RESET_AT=5000
TOP_ARGS_apb_isa := +APB_CHECK +FIRST_ACCESS

# Flush races that each run must hit (bit 0 same cycle, 1 and 2 consecutive
# cycles with the lower or higher PC first, 3 with a thread flush of the same
# thread, 4 with a trap of the other hart)
# The branch race is timed for fetch responses in request order. Its misses
# are fixed (only the scratch load misses), because each simulator draws its
# own random misses from the same seed, and they move the race.
TOP_ARGS_flush_branches = +FLUSH_COVER=4 +IFETCH_IN_ORDER +IMISS=0 +DMISS=0 \
                          +DSLOW=0:$(call top_symbol,flush_branches,flush_scratch)
TOP_ARGS_flush_trap := +FLUSH_COVER=8
TOP_ARGS_flush_cross_amo := +FLUSH_COVER=10 +DMISS=200

# Hart 1's branch kills must meet hart 0 at its reorder buffer cap
TOP_ARGS_flush_rob_cap := +CAP_COVER=0

# Shared-region programs with many misses, so that accesses overtake each other
TOP_ARGS_shared_mp := +DMISS=300
TOP_ARGS_shared_corr := +DMISS=300
TOP_ARGS_shared_lrsc := +DMISS=100

# Every flop of the core starts from a random value before reset
TOP_SIMOPTS_initstate_isa := $(call SIM_RANDOM_STATE,7,bsm_core)
TOP_SIMOPTS_initstate_sort := $(call SIM_RANDOM_STATE,11,bsm_core)

# Redundant mode and mode switches
TOP_MODE_SWITCH := switch_roundtrip switch_wfi switch_traffic switch_back_to_back \
                   switch_refused switch_irq_drain switch_irq_redundant
TOP_MODE_DIVERGE := diverge_loop diverge_pairops diverge_switch
TOP_MODE_PROGRAMS := $(addprefix red_,$(TOP_KERNELS)) $(addprefix parked_,$(TOP_KERNELS)) \
                     $(TOP_MODE_SWITCH) $(TOP_MODE_DIVERGE)
TOP_MODE_SEEDS ?= 1 2 3 4
TOP_MODE_UNITS := alu0 alu1 mul div lsu branch
TOP_MODE_SWEEP := 1 2 3 4 5 6 7 8
TOP_MODE_TESTS := $(addprefix red_,$(TOP_KERNELS)) $(addprefix parked_,$(TOP_KERNELS)) \
                  $(TOP_MODE_SWITCH) switch_tb_refused switch_reset_sort switch_parked_redundant \
                  $(addprefix red_random_,$(TOP_MODE_SEEDS)) $(addprefix diverge_,$(TOP_MODE_UNITS)) \
                  diverge_persistent diverge_store_release diverge_drain diverge_drain_persistent \
                  diverge_pair_amo diverge_pair_lrsc diverge_pair_device diverge_switch \
                  $(addprefix diverge_sweep_,$(TOP_MODE_SWEEP))
TOP_TESTS += $(TOP_MODE_TESTS)

TOP_MODE_VECTOR := +T1_VECTOR=80400000
TOP_MODE_LIMIT := +MAX_CYCLES=60000
$(foreach kernel,$(TOP_KERNELS),$(eval TOP_ARGS_red_$(kernel) := +MAX_CYCLES=400000))
$(foreach kernel,$(TOP_KERNELS),$(eval TOP_ARGS_parked_$(kernel) := +MAX_CYCLES=400000))
$(foreach test,$(filter-out switch_roundtrip switch_traffic switch_irq_drain,$(TOP_MODE_SWITCH)),$(eval TOP_ARGS_$(test) := \
  $(TOP_MODE_LIMIT)))
TOP_ARGS_switch_roundtrip := +MAX_CYCLES=400000
TOP_ARGS_switch_traffic := +DMISS=300 +IMISS=100 +DBACKPRESSURE=100 $(TOP_MODE_LIMIT)
TOP_ARGS_switch_irq_drain := +DMISS=1000 $(TOP_MODE_LIMIT)
TOP_PROGRAM_switch_tb_refused := sort
TOP_ARGS_switch_tb_refused := $(TOP_MODE_VECTOR) +MODE_WRITES=2000:3,2001:2 +MAX_CYCLES=400000
# Split to parked, parked to redundant and back, then to redundant again, written
# by the testbench
TOP_PROGRAM_switch_parked_redundant := random_4
TOP_ARGS_switch_parked_redundant := $(TOP_MODE_VECTOR) +HARTS=1 \
                                    +MODE_WRITES=40:0,3000:3,6000:0,9000:3
TOP_PROGRAM_switch_reset_sort := sort
TOP_ARGS_switch_reset_sort := $(TOP_MODE_VECTOR) +MODE_WRITES=3000:3 +RESET_AT=3004 +FIRST_ACCESS
$(foreach seed,$(TOP_MODE_SEEDS),$(eval TOP_PROGRAM_red_random_$(seed) := random_$(seed)))
$(foreach seed,$(TOP_MODE_SEEDS),$(eval TOP_ARGS_red_random_$(seed) := $(TOP_MODE_VECTOR) \
  +MODE_WRITES=40:3 +HARTS=1))

# Divergences of one copy in the work loop, once it runs in redundant mode
top_symbol = $$($(RISCV_PREFIX)nm $(TOP_BUILD)/prog/$(1).elf | awk '$$3 == "$(2)" {print $$1}')
TOP_MODE_RANGE := +DIVERGE_FROM=$(call top_symbol,diverge_loop,work_begin) \
                  +DIVERGE_TO=$(call top_symbol,diverge_loop,work_end)
TOP_MODE_AFTER := +DIVERGE_AFTER=1500 $(TOP_MODE_LIMIT) $(TOP_MODE_RANGE)
$(foreach unit,$(TOP_MODE_UNITS),$(eval TOP_PROGRAM_diverge_$(unit) := diverge_loop))
$(foreach unit,$(TOP_MODE_UNITS),$(eval TOP_ARGS_diverge_$(unit) := +DIVERGE=$(unit):1 \
  $$(TOP_MODE_AFTER) $(TOP_MODE_LIMIT)))
TOP_PROGRAM_diverge_persistent := diverge_loop
TOP_ARGS_diverge_persistent := +DIVERGE=alu:1:persistent $(TOP_MODE_AFTER) +MODE_AFTER_FATAL=2
TOP_PROGRAM_diverge_store_release := diverge_loop
TOP_ARGS_diverge_store_release := +DIVERGE=store:0 $(TOP_MODE_AFTER) +MODE_AFTER_FATAL=2

# Divergences at staggered cycles, for a mispredict that meets the recovery
$(foreach step,$(TOP_MODE_SWEEP),$(eval TOP_PROGRAM_diverge_sweep_$(step) := diverge_loop))
$(foreach step,$(TOP_MODE_SWEEP),$(eval TOP_ARGS_diverge_sweep_$(step) := +DIVERGE=alu:1 \
  +DIVERGE_AFTER=$(shell echo $$((1500 + 53 * $(step)))) $(TOP_MODE_LIMIT) $$(TOP_MODE_RANGE)))

# A request to leave redundant mode that arrives while a replay runs: the
# switch waits for the replayed instruction, and a persistent fault ends fatal
TOP_PROGRAM_diverge_drain := diverge_loop
TOP_ARGS_diverge_drain := +DIVERGE=alu:1 $(TOP_MODE_AFTER) +MODE_ON_REPLAY=2
TOP_PROGRAM_diverge_drain_persistent := diverge_loop
TOP_ARGS_diverge_drain_persistent := +DIVERGE=alu:1:persistent $(TOP_MODE_AFTER) +MODE_ON_REPLAY=2 \
                                     +MODE_AFTER_FATAL=2

# Pair operations across a replay, at the instruction that feeds them

TOP_PROGRAM_diverge_pair_amo := diverge_pairops
TOP_ARGS_diverge_pair_amo := $(TOP_MODE_LIMIT) +DIVERGE=alu:1 +DIVERGE_PC=$(call top_symbol,diverge_pairops,amo_operand)
TOP_PROGRAM_diverge_pair_lrsc := diverge_pairops
TOP_ARGS_diverge_pair_lrsc := $(TOP_MODE_LIMIT) +DIVERGE=alu:1 +DIVERGE_PC=$(call top_symbol,diverge_pairops,sc_operand)
TOP_PROGRAM_diverge_pair_device := diverge_pairops
TOP_ARGS_diverge_pair_device := $(TOP_MODE_LIMIT) +DIVERGE=alu:1 +DIVERGE_MASK=8 \
                                +DIVERGE_PC=$(call top_symbol,diverge_pairops,device_address)

# A divergence found in the stop step of a switch to split mode. The pair's
# device read answers late, and MODE is written while it waits.
TOP_ARGS_diverge_switch := $(TOP_MODE_LIMIT) +DIVERGE=alu:1 +MODE_AFTER_INJECTION=12:2 \
                           +DIVERGE_PC=$(call top_symbol,diverge_switch,switch_operand) \
                           +DSLOW=0:10000010 +DIVERGE_IN_SWITCH

# Kernels built to be called from a mode wrapper, for hart 0 and hart 1
$(TOP_BUILD)/obj/%_kernel.o: $(TOP_CASES)/%.c $(TOP_CASES)/bsm_test.h
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_CFLAGS) -DMAIN=kernel_main -c $< -o $@

$(TOP_BUILD)/obj/%_kernel1.o: $(TOP_CASES)/%.c $(TOP_CASES)/bsm_test.h
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_CFLAGS) -DMAIN=kernel_main1 -c $< -o $@.tmp
	$(TOP_OBJCOPY) --prefix-alloc-sections=.hart1 $@.tmp $@
	@rm -f $@.tmp

TOP_MODE_STARTUP := $(TOP_STARTUP) $(TOP_CASES)/bsm_mode.h
.PRECIOUS: $(TOP_BUILD)/obj/%_kernel.o $(TOP_BUILD)/obj/%_kernel1.o $(TOP_BUILD)/prog/red_%.elf \
           $(TOP_BUILD)/prog/parked_%.elf

$(TOP_BUILD)/prog/red_%.elf: $(TOP_BUILD)/obj/%_kernel.o $(TOP_CASES)/red_kernel.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/red_kernel.S $< -o $@

$(TOP_BUILD)/prog/parked_%.elf: $(TOP_BUILD)/obj/%_kernel.o $(TOP_CASES)/red_kernel.S \
    $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DRUN_MODE=MODE_PARKED $(TOP_CASES)/crt0.S $(TOP_CASES)/red_kernel.S \
	  $< -o $@

$(TOP_BUILD)/prog/switch_roundtrip.elf: $(TOP_CASES)/switch_roundtrip.S \
    $(TOP_BUILD)/obj/crc_kernel1.o $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< $(TOP_BUILD)/obj/crc_kernel1.o -o $@

$(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(filter-out switch_roundtrip,$(TOP_MODE_SWITCH)) \
    $(TOP_MODE_DIVERGE))): $(TOP_BUILD)/prog/%.elf: $(TOP_CASES)/%.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_MODE_PROGRAMS)))

# Mode switches that meet device accesses, AMOs and LR/SC pairs at the head,
# waiting for a response, on the port or queued behind one another. The
# testbench writes MODE 16 times (to redundant, split, parked, split, ...),
# 1,013 cycles apart, from a start that moves by 7 cycles from one step to
# the next. Steps 0 and 1 make hart 0's accesses answer late, steps 2 and 3
# let them hit. No held request may reach the port between an accepted write
# and the end of its switch (+SWITCH_ACCESS), and hart 0's counter loads,
# device stores, AMOs and successful SCs at the port must equal the
# program's own counts. The irq runs raise thread 0's timer in the cycle
# after the first write to each configuration.
TOP_ACCESS_KINDS := device amo lrsc mixed
TOP_ACCESS_STEPS := 0 1 2 3
TOP_ACCESS_IRQ := redundant split parked
TOP_ACCESS_PROGRAMS := $(addprefix switch_access_,$(TOP_ACCESS_KINDS) irq)
TOP_ACCESS := $(foreach kind,$(TOP_ACCESS_KINDS),$(addprefix switch_access_$(kind)_,$(TOP_ACCESS_STEPS))) \
              $(addprefix switch_access_irq_,$(TOP_ACCESS_IRQ))
TOP_TESTS += $(TOP_ACCESS)

TOP_ACCESS_FLAGS_device := -DACCESS_DEVICE
TOP_ACCESS_FLAGS_amo := -DACCESS_AMO
TOP_ACCESS_FLAGS_lrsc := -DACCESS_LRSC
TOP_ACCESS_FLAGS_mixed := -DACCESS_MIXED
TOP_ACCESS_FLAGS_irq := -DACCESS_MIXED -DIRQ_EXPECTED=1

$(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(TOP_ACCESS_PROGRAMS))): $(TOP_BUILD)/prog/switch_access_%.elf: \
    $(TOP_CASES)/switch_access.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_ACCESS_FLAGS_$*) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_ACCESS_PROGRAMS)) \
    $(addsuffix .elf,$(TOP_ACCESS_PROGRAMS)))

# MODE writes of a step: value list, first cycle
TOP_ACCESS_VALUES := 3 2 0 2 3 0 3 2 0 2 3 0 3 2 0 2
top_access_writes = +MODE_WRITES=$(shell i=0; sep=; for value in $(TOP_ACCESS_VALUES); do \
  printf '%s%d:%s' "$$sep" $$(( 800 + 7 * $(1) + 1013 * i )) $$value; sep=,; i=$$((i + 1)); done)

# The doublewords that answer late for hart 0 in steps 0 and 1
TOP_ACCESS_SLOW_device = +DSLOW=0:10000010
TOP_ACCESS_SLOW_amo = +DSLOW=0:$(call top_symbol,switch_access_amo,amo_word)
TOP_ACCESS_SLOW_lrsc = +DSLOW=0:$(call top_symbol,switch_access_lrsc,lrsc_word)
TOP_ACCESS_SLOW_mixed = +DSLOW=0:10000010,0:$(call top_symbol,switch_access_mixed,amo_word)
TOP_ACCESS_ARGS = $(TOP_MODE_VECTOR) +HARTS=1 +DMISS=300 +DBACKPRESSURE=200 +SWITCH_ACCESS \
                  +SWITCH_ACCESS_COUNT=$(call top_symbol,$(1),access_counts) +SWITCH_ACCESS_MET=1 \
                  +MAX_CYCLES=200000
$(foreach kind,$(TOP_ACCESS_KINDS),$(foreach step,$(TOP_ACCESS_STEPS),$(eval \
  TOP_PROGRAM_switch_access_$(kind)_$(step) := switch_access_$(kind))))
$(foreach kind,$(TOP_ACCESS_KINDS),$(foreach step,$(TOP_ACCESS_STEPS),$(eval \
  TOP_ARGS_switch_access_$(kind)_$(step) = $$(call TOP_ACCESS_ARGS,switch_access_$(kind)) \
  $$(call top_access_writes,$(step)) $(if $(filter 0 1,$(step)),$$(TOP_ACCESS_SLOW_$(kind))))))

TOP_ACCESS_IRQ_VALUE_redundant := 3
TOP_ACCESS_IRQ_VALUE_split := 2
TOP_ACCESS_IRQ_VALUE_parked := 0
$(foreach target,$(TOP_ACCESS_IRQ),$(eval TOP_PROGRAM_switch_access_irq_$(target) := switch_access_irq))
$(foreach target,$(TOP_ACCESS_IRQ),$(eval TOP_ARGS_switch_access_irq_$(target) = \
  $$(call TOP_ACCESS_ARGS,switch_access_irq) $$(call top_access_writes,0) $$(TOP_IRQ_BOUND) \
  +IRQ_AT_MODE_WRITE=$(TOP_ACCESS_IRQ_VALUE_$(target)):1))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_ACCESS)))

# LR reservations across each kind of refetch, in split and redundant mode
TOP_MODE_CORNER := lrsc_refetch lrsc_refetch_red red_order
TOP_TESTS += $(TOP_MODE_CORNER)

$(TOP_BUILD)/prog/lrsc_refetch.elf: $(TOP_CASES)/lrsc_refetch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/lrsc_refetch_red.elf: $(TOP_CASES)/lrsc_refetch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT $(TOP_CASES)/crt0.S $< -o $@

TOP_ARGS_lrsc_refetch := +DMISS=200
TOP_ARGS_lrsc_refetch_red := +DMISS=200 $(TOP_MODE_LIMIT)

# U-mode wfi, menvcfg and the counters as pair operations in redundant mode
TOP_TESTS += privilege_red

$(TOP_BUILD)/prog/privilege_red.elf: $(TOP_CASES)/privilege.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT $(TOP_CASES)/crt0.S $< -o $@

TOP_ARGS_privilege_red := $(TOP_MODE_LIMIT)

# An ordering violation in thread 0's copy only. Thread 0 misses on the
# store's pointer and thread 1 on the load's, and nothing else misses.
$(TOP_BUILD)/prog/red_order.elf: $(TOP_CASES)/red_order.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

TOP_ARGS_red_order := $(TOP_MODE_LIMIT) +DMISS=0 +MARKS_ONLY=0 \
                      +DSLOW=0:$(call top_symbol,red_order,store_pointer),1:$(call top_symbol,red_order,load_pointer)

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_MODE_CORNER) privilege_red))

# Pair operations whose fetch answer differs between the copies
# (+IFETCH_PATCH). The program turns the watchdog off, so only the comparator
# can end a wait. In a _t<n> run copy n holds an addi where the other copy
# holds the pair operation. The patch ends at the first replay, except in the
# _persistent runs, which end fatal.
TOP_PATCH_SITES := device_store device_load amo lr
TOP_PATCH := patch_pairops $(foreach site,$(TOP_PATCH_SITES),patch_$(site)_t0 patch_$(site)_t1) \
             patch_device_load_rd_t0 patch_device_load_rd_t1 \
             patch_fence patch_fence_i patch_csr_write patch_ecall patch_amo_or patch_amo_persistent \
             patch_fence_persistent
TOP_TESTS += $(TOP_PATCH)

$(TOP_BUILD)/prog/patch_pairops.elf: $(TOP_CASES)/patch_pairops.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(TOP_BUILD)/prog/patch_pairops.hex

# Words of the other copy: addi t2, t2, 1, fence, fence.i, csrw mepc, zero,
# ecall, amoor.d s3, s2, (s1) and ld s4, 16(s1)
TOP_PATCH_ADDI := 00138393
TOP_PATCH_FENCE := 0ff0000f
TOP_PATCH_FENCE_I := 0000100f
TOP_PATCH_CSR_WRITE := 34101073
TOP_PATCH_ECALL := 00000073
TOP_PATCH_AMOOR := 4124b9af
TOP_PATCH_LD_S4 := 0104ba03

# Patch of thread, site, word and, for a patch that ends at the replay, once
top_patch = +IFETCH_PATCH=$(1):$(call top_symbol,patch_pairops,site_$(2)):$(3)$(if $(4),:$(4))

# Only the comparator sees an addi against another instruction, so the
# syndrome must name the instruction group (bit 12)
TOP_PATCH_ARGS := $(TOP_MODE_LIMIT) +RESTART_BOUND
TOP_PATCH_GROUP := $(TOP_PATCH_ARGS) +PATCH_SYNDROME=1000
$(foreach test,$(filter-out patch_pairops,$(TOP_PATCH)),$(eval TOP_PROGRAM_$(test) := patch_pairops))
TOP_ARGS_patch_pairops := $(TOP_MODE_LIMIT)
TOP_ARGS_patch_device_store_t0 := $(TOP_PATCH_GROUP) $(call top_patch,0,device_store,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_device_store_t1 := $(TOP_PATCH_GROUP) $(call top_patch,1,device_store,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_device_load_t0 := $(TOP_PATCH_GROUP) $(call top_patch,0,device_load,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_device_load_t1 := $(TOP_PATCH_GROUP) $(call top_patch,1,device_load,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_device_load_rd_t0 := $(TOP_PATCH_GROUP) $(call top_patch,0,device_load,$(TOP_PATCH_LD_S4),once)
TOP_ARGS_patch_device_load_rd_t1 := $(TOP_PATCH_GROUP) $(call top_patch,1,device_load,$(TOP_PATCH_LD_S4),once)
TOP_ARGS_patch_amo_t0 := $(TOP_PATCH_GROUP) $(call top_patch,0,amo,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_amo_t1 := $(TOP_PATCH_GROUP) $(call top_patch,1,amo,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_lr_t0 := $(TOP_PATCH_GROUP) $(call top_patch,0,lr,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_lr_t1 := $(TOP_PATCH_GROUP) $(call top_patch,1,lr,$(TOP_PATCH_ADDI),once)
TOP_ARGS_patch_fence := $(TOP_PATCH_GROUP) $(call top_patch,1,plain,$(TOP_PATCH_FENCE),once)
TOP_ARGS_patch_fence_i := $(TOP_PATCH_GROUP) $(call top_patch,0,plain,$(TOP_PATCH_FENCE_I),once)
TOP_ARGS_patch_csr_write := $(TOP_PATCH_GROUP) $(call top_patch,1,plain,$(TOP_PATCH_CSR_WRITE),once)
TOP_ARGS_patch_ecall := $(TOP_PATCH_GROUP) $(call top_patch,0,plain,$(TOP_PATCH_ECALL),once)

# The load/store unit holds both AMOs until the comparator has the words, so
# only the comparator can report them
TOP_ARGS_patch_amo_or := $(TOP_PATCH_GROUP) $(call top_patch,1,amo,$(TOP_PATCH_AMOOR),once)

# Patches given every time, which end fatal after two replays
TOP_ARGS_patch_amo_persistent := $(TOP_PATCH_GROUP) $(call top_patch,1,amo,$(TOP_PATCH_ADDI)) \
                                 +MODE_AFTER_FATAL=2
TOP_ARGS_patch_fence_persistent := $(TOP_PATCH_GROUP) $(call top_patch,1,plain,$(TOP_PATCH_FENCE)) \
                                   +MODE_AFTER_FATAL=2

# Device accesses of patch_pairops whose base address is flipped in one copy
# as it enters address generation (+DIVERGE=address). Bits 31 and 28 and 21
# move DEVICE_BASE into the data region of hart 0, so the flipped copy's
# access is ordinary and completes while the other copy waits as a pair
# operation. The watchdog is off, so only the pair-wait rule ends the wait,
# and its syndrome names no field group and not the store views.
TOP_ADDRESS_SITES := device_load device_store
TOP_ADDRESS := $(foreach site,$(TOP_ADDRESS_SITES),addr_$(site)_t0 addr_$(site)_t1) \
               addr_device_load_persistent
TOP_TESTS += $(TOP_ADDRESS)

TOP_ADDRESS_MASK := 90200000
top_address = +DIVERGE=address:$(1) +DIVERGE_MASK=$(TOP_ADDRESS_MASK) \
              +DIVERGE_PC=$(call top_symbol,patch_pairops,site_$(2))
TOP_ADDRESS_ARGS := $(TOP_MODE_LIMIT) +RESTART_BOUND +SYNDROME_CLEAR=f200
$(foreach test,$(TOP_ADDRESS),$(eval TOP_PROGRAM_$(test) := patch_pairops))
$(foreach site,$(TOP_ADDRESS_SITES),$(foreach thread,0 1,$(eval TOP_ARGS_addr_$(site)_t$(thread) = \
  $$(TOP_ADDRESS_ARGS) $$(call top_address,$(thread),$(site)))))
TOP_ARGS_addr_device_load_persistent = $(TOP_ADDRESS_ARGS) \
                                       $(call top_address,1:persistent,device_load) +MODE_AFTER_FATAL=2

# A device store at the start of a fetch block whose first fetch by one copy
# is answered with another store (+IFETCH_PATCH with :first). In the _offset
# runs copy 1 stores at offset 0x18 instead of 0x10, in the _data runs copy 0
# stores s2 instead of t1. The pair must replay once and then send the store
# once with the data 5, which the access monitor counts against the program.
# The seed sets the cycle of the replay and the field groups in its syndrome.
# Most seeds replay on the instruction group (syndrome 0x1029), and each list
# keeps seeds whose replay comes later with syndrome 0x0410.
TOP_BLOCK_KINDS := offset data
TOP_BLOCK_SEEDS_offset := 1 13 61 92
TOP_BLOCK_SEEDS_data := 1 2 3 77
TOP_BLOCK := $(foreach kind,$(TOP_BLOCK_KINDS),\
               $(addprefix patch_block_$(kind)_,$(TOP_BLOCK_SEEDS_$(kind))))
TOP_TESTS += $(TOP_BLOCK)

$(TOP_BUILD)/prog/patch_store_block.elf: $(TOP_CASES)/patch_store_block.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(TOP_BUILD)/prog/patch_store_block.hex

# Copy and word of each patch: sd t1, 0x18(s6) and sd s2, 0x10(s6)
TOP_BLOCK_THREAD_offset := 1
TOP_BLOCK_THREAD_data := 0
TOP_BLOCK_WORD_offset := 006b3c23
TOP_BLOCK_WORD_data := 012b3823
TOP_BLOCK_SITE = $(call top_symbol,patch_store_block,site_block_store)
TOP_BLOCK_ARGS = $(TOP_PATCH_ARGS) \
                 +IFETCH_PATCH=$(TOP_BLOCK_THREAD_$(1)):$(TOP_BLOCK_SITE):$(TOP_BLOCK_WORD_$(1)):first \
                 +IRQ_ACCESS=$(TOP_BLOCK_SITE):10000410 +IRQ_ACCESS_DATA=5 +IRQ_ACCESS_NO_IRQ \
                 +IRQ_ACCESS_COUNT=$(call top_symbol,patch_store_block,access_counts)
$(foreach test,$(TOP_BLOCK),$(eval TOP_PROGRAM_$(test) := patch_store_block))
$(foreach test,$(TOP_BLOCK),$(eval TOP_SEED_$(test) := $(lastword $(subst _, ,$(test)))))
$(foreach kind,$(TOP_BLOCK_KINDS),$(foreach seed,$(TOP_BLOCK_SEEDS_$(kind)),$(eval \
  TOP_ARGS_patch_block_$(kind)_$(seed) = $$(call TOP_BLOCK_ARGS,$(kind)))))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_BLOCK)))

# Sites of race_pairops whose word differs in one copy by a register, offset,
# CSR, order or size, with the watchdog off. The _p<n> build starts each site
# n words into its fetch block (dv/race.mk). In patch_device_load_dest_t<n>
# the copies differ only in rd, which the load/store unit leaves to the
# comparator, so the pair must wait until the head words agree.
# In patch_device_store_offset_t0 (seed 5) and patch_device_load_offset_t0
# (seed 3) the load/store unit's compare of the device access falls in the
# cycle of the recovery flush.
TOP_PAIR_PATCH :=
top-programs: race-programs

# Run patch_<point>_t<thread> on the build with the given pad: point, thread, pad
define top_pair_patch
TOP_PAIR_PATCH += patch_$(1)_t$(2)
TOP_PROGRAM_patch_$(1)_t$(2) := race_pairops_p$(3)
TOP_ARGS_patch_$(1)_t$(2) = $$(call race_patch_args,$$(filter $(1):%,$$(RACE_POINTS)),$(2),$(3))
endef

$(eval $(call top_pair_patch,device_load_dest,0,1))
$(eval $(call top_pair_patch,device_load_dest,1,2))
$(eval $(call top_pair_patch,device_store_offset,0,0))
$(eval $(call top_pair_patch,device_store_data,1,2))
$(eval $(call top_pair_patch,device_load_offset,0,2))
$(eval $(call top_pair_patch,amo_dest,1,1))
$(eval $(call top_pair_patch,lr_word,0,2))
$(eval $(call top_pair_patch,sc_source,1,0))
$(eval $(call top_pair_patch,csr_write_source,0,3))
$(eval $(call top_pair_patch,csr_read_number,1,2))
$(eval $(call top_pair_patch,counter_number,0,1))
$(eval $(call top_pair_patch,fence_order,1,0))
$(eval $(call top_pair_patch,fence_i_fence,0,3))
$(eval $(call top_pair_patch,ecall_ebreak,1,1))
$(eval $(call top_pair_patch,store_data,0,2))
$(eval $(call top_pair_patch,load_offset,1,3))
TOP_SEED_patch_device_store_offset_t0 := 5
TOP_SEED_patch_device_load_offset_t0 := 3
TOP_TESTS += $(TOP_PAIR_PATCH)

# Recoveries raised in the cycle in which an AMO or an error device load is
# accepted. The _held runs count the replay bound from the response, which a
# restart ahead of the response meets at once.
TOP_RECOVER := recover_access recover_access_red recover_access_held recover_access_held_red
TOP_TESTS += $(TOP_RECOVER)
TOP_RECOVER_ARGS = +RECOVER_AT=amo,device +ALLOW_FAULT_EVENTS +DMISS=0 \
                   +DSLOW=0:$(call top_symbol,$(1),access_counter)

$(TOP_BUILD)/prog/recover_access.elf: $(TOP_CASES)/recover_access.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/recover_access_red.elf: $(TOP_CASES)/recover_access.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT $(TOP_CASES)/crt0.S $< -o $@

TOP_PROGRAM_recover_access_held := recover_access
TOP_PROGRAM_recover_access_held_red := recover_access_red
TOP_ARGS_recover_access := $(call TOP_RECOVER_ARGS,recover_access)
TOP_ARGS_recover_access_red := $(call TOP_RECOVER_ARGS,recover_access_red) $(TOP_MODE_LIMIT)
TOP_ARGS_recover_access_held := $(call TOP_RECOVER_ARGS,recover_access) +RECOVER_BOUND_FROM_RESPONSE
TOP_ARGS_recover_access_held_red := $(call TOP_RECOVER_ARGS,recover_access_red) $(TOP_MODE_LIMIT) \
                                    +RECOVER_BOUND_FROM_RESPONSE

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,recover_access recover_access_red))

# The same map entry upset in copy A and copy B. One bit in each copy is
# corrected, two bits in each copy of a speculative entry start a recovery.
# These runs take the upset injector and leave out the unit checkers.
TOP_MAP_BOTH := upset_map_both upset_map_both_red upset_map_both_double
TOP_TESTS += $(TOP_MAP_BOTH)
TOP_MAP_BOTH_ARGS := +UPSETS=16 +UPSET_GAP=600 +UPSET_TARGETS=map +UPSET_BOTH_COPIES \
                     +ALLOW_FAULT_EVENTS +MAX_CYCLES=400000
TOP_PROGRAM_upset_map_both := smt_sort_crc
TOP_PROGRAM_upset_map_both_red := sort
TOP_PROGRAM_upset_map_both_double := smt_sort_crc
$(foreach test,$(TOP_MAP_BOTH),$(eval TOP_FILES_$(test) = $$(UPSET_SIM_FILES)))
TOP_ARGS_upset_map_both := $(TOP_MAP_BOTH_ARGS) +EXPECT_EVENTS=1
TOP_ARGS_upset_map_both_red := $(TOP_MAP_BOTH_ARGS) +EXPECT_EVENTS=1 $(TOP_MODE_VECTOR) \
                               +MODE_WRITES=40:3 +HARTS=1
TOP_ARGS_upset_map_both_double := $(TOP_MAP_BOTH_ARGS) +EXPECT_EVENTS=2 +UPSET_BITS=2 \
                                  +UPSET_SPECULATIVE_MAP

# Two bits of s2's speculative map entry upset in both copies, while a loop
# reads s2 only with CSR writes, each followed by more CSR accesses and
# fences. The rename hold checker must see system instructions behind an
# erroneous lookup.
TOP_DIRECTED += hold_system
TOP_HOLD_SYSTEM := upset_hold_system
TOP_TESTS += $(TOP_HOLD_SYSTEM)
TOP_PROGRAM_upset_hold_system := hold_system
TOP_FILES_upset_hold_system = $(UPSET_SIM_FILES)
TOP_ARGS_upset_hold_system := +UPSETS=16 +UPSET_GAP=1500 +UPSET_TARGETS=map +UPSET_BOTH_COPIES \
                              +UPSET_BITS=2 +UPSET_SPECULATIVE_MAP +UPSET_MAP_ENTRY=18 \
                              +ALLOW_FAULT_EVENTS +EXPECT_EVENTS=2 +EXPECT_HOLD_SYSTEM \
                              +MAX_CYCLES=400000

top_program = $(if $(TOP_PROGRAM_$(1)),$(TOP_PROGRAM_$(1)),$(1))
# Seed of a run: TOP_SEED_<run>, the number of a random program, or 1
top_seed = $(or $(TOP_SEED_$(1)),$(if $(filter random_%,$(1)),$(patsubst random_%,%,$(1)),1))

TOP_SIM_FILES := -f $(TOP_RTL_FILES) $(TOP_ASSERT_FILES) -f $(TOP_TB_FILES)
TOP_GEN_FILES := dv/tb/bsm_gen_pkg.sv dv/tb/bsm_gen_top.sv

.PHONY: test-top top-programs top-runs top-smoke ipc tb-verilator
.PRECIOUS: $(TOP_BUILD)/prog/%.elf $(TOP_BUILD)/prog/%.hex $(TOP_BUILD)/gen/%.S $(TOP_BUILD)/obj/%.o

# Kernel objects for hart 0, and for hart 1 with its sections renamed
$(TOP_BUILD)/obj/%_hart0.o: $(TOP_CASES)/%.c $(TOP_CASES)/bsm_test.h
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_CFLAGS) -DMAIN=main0 -c $< -o $@

$(TOP_BUILD)/obj/%_hart1.o: $(TOP_CASES)/%.c $(TOP_CASES)/bsm_test.h
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_CFLAGS) -DMAIN=main1 -c $< -o $@.tmp
	$(TOP_OBJCOPY) --prefix-alloc-sections=.hart1 $@.tmp $@
	@rm -f $@.tmp

# Program images
$(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(TOP_KERNELS))): $(TOP_BUILD)/prog/%.elf: \
    $(TOP_BUILD)/obj/%_hart0.o $(TOP_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(TOP_DIRECTED))): $(TOP_BUILD)/prog/%.elf: \
    $(TOP_CASES)/%.S $(TOP_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/smt_sort_crc.elf: $(TOP_BUILD)/obj/sort_hart0.o $(TOP_BUILD)/obj/crc_hart1.o \
    $(TOP_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $(filter %.o,$^) -o $@

$(TOP_BUILD)/prog/smt_matmul_listwalk.elf: $(TOP_BUILD)/obj/matmul_hart0.o \
    $(TOP_BUILD)/obj/listwalk_hart1.o $(TOP_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $(filter %.o,$^) -o $@

# Interrupts on hart 1 while hart 0 runs a kernel
$(TOP_BUILD)/prog/interrupts_hart1.elf: $(TOP_CASES)/interrupts.S $(TOP_BUILD)/obj/crc_hart0.o \
    $(TOP_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DHART=1 $(TOP_CASES)/crt0.S $< $(TOP_BUILD)/obj/crc_hart0.o -o $@

# Random programs for both harts, from the stream generator
$(TOP_BUILD)/gen/random_%.S: $(TOP_GEN_FILES)
	@mkdir -p $(dir $@)
	@echo "generate: seed $*"
	@$(SIM) $(call SIM_CACHE,$(TOP_CACHE)) $(TOP_GEN_FILES) $(SIM_TOP) bsm_gen_top $(SIM_SEED) $* +SEED=$* \
	  +LEN=$(TOP_RANDOM_LENGTH) +HARTS=3 +OUT=$@ > $@.log 2>&1 || (cat $@.log; exit 1)

$(TOP_BUILD)/prog/random_%.elf: $(TOP_BUILD)/gen/random_%.S $(TOP_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/%.hex: $(TOP_BUILD)/prog/%.elf
	$(TOP_OBJCOPY) -O verilog $< $@

top-programs: $(addprefix $(TOP_BUILD)/prog/, $(addsuffix .hex,$(TOP_KERNELS) $(TOP_DIRECTED) \
    $(addprefix smt_,$(TOP_PAIRS)) interrupts_hart1 $(TOP_RANDOM)))

# Compiled testbenches, kept by the simulator and shared by every run of the
# same sources
TOP_CACHE := $(TOP_BUILD)/cache
TOP_CACHE_READY := $(TOP_CACHE)/bsm_tb_top.ready

# Compile the usual sources once ahead of the runs, so that parallel runs load
# one build instead of each compiling its own. The short run stops at its
# cycle limit, and it counts once the testbench has printed its summary.
$(TOP_CACHE_READY): $(shell cat $(TOP_RTL_FILES) $(TOP_TB_FILES) 2>/dev/null) $(TOP_ASSERT_FILES) \
    $(TOP_BUILD)/prog/$(TOP_SMOKE).hex
	@mkdir -p $(TOP_CACHE)
	@echo "compile: bsm_tb_top"
	@start=$$(date +%s); \
	$(SIM) $(call SIM_CACHE,$(TOP_CACHE)) $(TOP_SIM_FILES) $(SIM_TOP) bsm_tb_top $(SIM_SEED) 1 \
	  +IMAGE=$(TOP_BUILD)/prog/$(TOP_SMOKE).hex +MAX_CYCLES=1 > $(TOP_CACHE)/compile.log 2>&1; \
	if grep -q '^\[ref\] [0-9]* notes' $(TOP_CACHE)/compile.log; then \
	  echo "compile: bsm_tb_top done in $$(($$(date +%s) - start)) s"; touch $@; \
	else tail -n 30 $(TOP_CACHE)/compile.log; exit 1; fi

.PHONY: top-compile

top-compile: $(TOP_CACHE_READY)

# Expected length of each run (TOP_CYCLES_<run>), for the order of the runs
# and their watchdog. Set TOP_LENGTHS empty when you lengthen the programs
# (TOP_RANDOM_LENGTH, say), so that every run keeps its own limit.
TOP_LENGTHS ?= dv/run_lengths.mk
ifneq ($(TOP_LENGTHS),)
-include $(TOP_LENGTHS)
endif

# Runs from the longest down, so that no long run starts last. A run with no
# expected length goes first.
top_longest_first = $(shell printf '%s %s\n' $(foreach test,$(1),$(or $(TOP_CYCLES_$(test)),999999999) \
  $(test)) | sort -s -k1,1nr | cut -d' ' -f2)

# Watchdog of a run with an expected length, at twice that length and 20,000
# cycles more. It comes ahead of the run's own arguments, because the first
# +MAX_CYCLES counts, so that a hung run ends soon after its passing length.
# Window runs keep their own limit, which follows TOP_WINDOW.
top_watchdog = $(if $(and $(TOP_CYCLES_$(1)),$(if $(filter +WINDOW=%,$(TOP_ARGS_$(1))),,window)), \
  +MAX_CYCLES=$(shell echo $$(( 2 * $(TOP_CYCLES_$(1)) + 20000 ))))

# One simulation. The result file holds PASS or FAIL and is written last.
$(TOP_BUILD)/run/%.result: | top-programs $(TOP_CACHE_READY)
	@mkdir -p $(dir $@)
	@echo "run: $* (program $(call top_program,$*))"
	@start=$$(date +%s); \
	$(SIM) $(call SIM_CACHE,$(TOP_CACHE)) $(or $(TOP_FILES_$*),$(TOP_SIM_FILES)) $(SIM_TOP) bsm_tb_top \
	  $(SIM_SEED) $(call top_seed,$*) $(TOP_SIMOPTS_$*) \
	  +IMAGE=$(TOP_BUILD)/prog/$(call top_program,$*).hex +SEED=$(call top_seed,$*) \
	  $(call top_watchdog,$*) $(TOP_ARGS_$*) $(TOP_FETCH_ARGS) > $(TOP_BUILD)/run/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $(TOP_BUILD)/run/$*.log; then \
	  echo PASS > $@; else echo FAIL > $@; fi; \
	summary=$$(grep -m1 '^total:' $(TOP_BUILD)/run/$*.log || echo no summary); \
	echo "done: $* $$(cat $@) in $$(($$(date +%s) - start)) s ($$summary)"

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_TESTS)))

# Runs that fail for a reason in the README's known issues. A failure of one
# of them is printed and counted apart, and does not fail test-top.
TOP_KNOWN_ISSUES :=

# Every directed program, kernel and random seed, then a summary
# Only this target's results are removed, because other targets that write
# to the same folder can run beside it.
test-top:
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_TESTS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) top-programs
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(call top_longest_first,$(TOP_TESTS)))) || true
	@passed=0; failed=0; known=0; \
	echo "top-level summary:"; \
	for test in $(TOP_TESTS); do \
	  result=$$(cat $(TOP_BUILD)/run/$$test.result 2>/dev/null || echo FAIL); \
	  note=""; \
	  case " $(TOP_KNOWN_ISSUES) " in *" $$test "*) note=" (known issue)";; esac; \
	  printf "  %-22s %s%s\n" $$test $$result "$$note"; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  elif [ -n "$$note" ]; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "logs in $(TOP_BUILD)/run"; \
	echo "top: $$known known issues failed, as the README lists"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# One program, for a quick look at a build
top-smoke:
	@rm -f $(TOP_BUILD)/run/$(TOP_SMOKE).result
	@$(MAKE) --no-print-directory $(TOP_BUILD)/run/$(TOP_SMOKE).result
	@tail -n 20 $(TOP_BUILD)/run/$(TOP_SMOKE).log
	@grep -q PASS $(TOP_BUILD)/run/$(TOP_SMOKE).result


# The same testbench under Verilator, for coverage, running one program
TOP_VERILATOR_DIR := $(TOP_BUILD)/verilator

tb-verilator: $(TOP_BUILD)/prog/$(TOP_SMOKE).hex
	@mkdir -p $(TOP_VERILATOR_DIR)
	@echo "verilator: building bsm_tb_top"
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(TOP_JOBS) \
	  --top-module bsm_tb_top $(TOP_SIM_FILES) -Mdir $(TOP_VERILATOR_DIR) -o bsm_tb \
	  > $(TOP_VERILATOR_DIR)/build.log 2>&1 || (tail -n 40 $(TOP_VERILATOR_DIR)/build.log; exit 1)
	@echo "verilator: running $(TOP_SMOKE)"
	@$(TOP_VERILATOR_DIR)/bsm_tb +IMAGE=$(TOP_BUILD)/prog/$(TOP_SMOKE).hex +SEED=1 \
	  +verilator+seed+1 > $(TOP_VERILATOR_DIR)/$(TOP_SMOKE).log 2>&1; \
	status=$$?; tail -n 12 $(TOP_VERILATOR_DIR)/$(TOP_SMOKE).log; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $(TOP_VERILATOR_DIR)/$(TOP_SMOKE).log; then \
	  echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; exit 1; fi

# Redundant-mode throughput of each kernel against 65% of its single-thread
# throughput with thread 1 parked. A miss is listed, and the target passes.
TOP_RED_IPC_TESTS := $(addprefix red_,$(TOP_KERNELS)) $(addprefix parked_,$(TOP_KERNELS))
TOP_RED_TARGET ?= 65

.PHONY: red-ipc

red-ipc:
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_RED_IPC_TESTS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_RED_IPC_TESTS))) || true
	@echo "redundant-mode IPC against $(TOP_RED_TARGET)% of single-thread IPC, thread 1 parked"
	@printf "  %-10s %-8s %-8s %9s %9s %7s  %s\n" kernel parked red "IPC parked" "IPC red" ratio target
	@misses=""; \
	for kernel in $(TOP_KERNELS); do \
	  parked=$$(grep -m1 '^hart 0 region:' $(TOP_BUILD)/run/parked_$$kernel.log 2>/dev/null | \
	    sed -n 's/.*IPC \([0-9.]*\).*/\1/p'); \
	  red=$$(grep -m1 '^hart 0 region:' $(TOP_BUILD)/run/red_$$kernel.log 2>/dev/null | \
	    sed -n 's/.*IPC \([0-9.]*\).*/\1/p'); \
	  if [ -n "$$parked" ] && [ -n "$$red" ]; then \
	    ratio=$$(awk -v r=$$red -v p=$$parked 'BEGIN { printf "%.1f", 100 * r / p }'); \
	    verdict=$$(awk -v x=$$ratio -v t=$(TOP_RED_TARGET) 'BEGIN { print (x >= t) ? "met" : "missed" }'); \
	    ratio="$$ratio%"; \
	  else ratio=n/a; verdict=missed; fi; \
	  [ "$$verdict" = met ] || misses="$$misses $$kernel"; \
	  printf "  %-10s %-8s %-8s %9s %9s %7s  %s\n" $$kernel \
	    $$(cat $(TOP_BUILD)/run/parked_$$kernel.result 2>/dev/null || echo FAIL) \
	    $$(cat $(TOP_BUILD)/run/red_$$kernel.result 2>/dev/null || echo FAIL) \
	    "$${parked:-n/a}" "$${red:-n/a}" "$$ratio" $$verdict; \
	done; \
	if [ -n "$$misses" ]; then echo "target missed:$$misses"; else echo "target met on every kernel"; fi

# Self-test of the redundant-mode scoreboard and the mode model, no core
.PHONY: mode-selftest

mode-selftest:
	@mkdir -p $(TOP_BUILD)/selftest
	@echo "selftest: scoreboard and mode model"
	@$(SIM) rtl/bsm_pkg.sv dv/tb/bsm_ref_pkg.sv dv/tb/bsm_mode_model_pkg.sv \
	  dv/tb/bsm_mode_selftest.sv $(SIM_TOP) bsm_mode_selftest > $(TOP_BUILD)/selftest/mode.log 2>&1; \
	status=$$?; grep "^selftest" $(TOP_BUILD)/selftest/mode.log; \
	if [ $$status -ne 0 ] || ! grep -q "checks, 0 failed" $(TOP_BUILD)/selftest/mode.log; then \
	  tail -n 20 $(TOP_BUILD)/selftest/mode.log; exit 1; fi

# The sweep passes when every run passed and at least one mispredict met a
# divergence report
.PHONY: diverge-sweep

diverge-sweep:
	@rm -f $(addprefix $(TOP_BUILD)/run/diverge_sweep_,$(addsuffix .result,$(TOP_MODE_SWEEP)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/diverge_sweep_,$(addsuffix .result,$(TOP_MODE_SWEEP))) || true
	@passed=0; meets=0; \
	for step in $(TOP_MODE_SWEEP); do \
	  result=$$(cat $(TOP_BUILD)/run/diverge_sweep_$$step.result 2>/dev/null || echo FAIL); \
	  count=$$(sed -n 's/^diverge: .* \([0-9]*\) mispredicts met.*/\1/p' \
	    $(TOP_BUILD)/run/diverge_sweep_$$step.log 2>/dev/null); \
	  printf "  diverge_sweep_%-3s %-4s %s mispredicts met a divergence report\n" $$step $$result \
	    "$${count:-n/a}"; \
	  [ "$$result" = PASS ] && passed=$$((passed + 1)); meets=$$((meets + $${count:-0})); \
	done; \
	echo "diverge sweep: $$passed of $(words $(TOP_MODE_SWEEP)) passed, $$meets meetings"; \
	[ $$passed -eq $(words $(TOP_MODE_SWEEP)) ] && [ $$meets -gt 0 ]
# Throughput windows
#
# A window opens when every running hart has marked the start of its kernel
# and closes TOP_WINDOW cycles later. Each kernel loops on fresh input until
# it reads the window as closed. Split-mode throughput runs every pair of
# kernels, single-thread IPC runs each kernel with hart 1 idle.
TOP_WINDOW ?= 100000
TOP_TP_PAIRS := sort_crc sort_matmul sort_listwalk crc_matmul crc_listwalk matmul_listwalk
TOP_TP_TESTS := $(addprefix tp_,$(TOP_TP_PAIRS))
TOP_IPC_TESTS := $(addprefix ipc_,$(TOP_KERNELS))
TOP_WINDOW_ARGS := +WINDOW=$(TOP_WINDOW) +MAX_CYCLES=$(shell echo $$(( $(TOP_WINDOW) * 4 + 200000 )))

define top_pair_program
$(TOP_BUILD)/prog/smt_$(1)_$(2).elf: $(TOP_BUILD)/obj/$(1)_hart0.o $(TOP_BUILD)/obj/$(2)_hart1.o \
    $(TOP_STARTUP)
	@mkdir -p $$(dir $$@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $$(filter %.o,$$^) -o $$@
endef

$(foreach pair,$(filter-out $(TOP_PAIRS),$(TOP_TP_PAIRS)),$(eval $(call top_pair_program,$(word \
  1,$(subst _, ,$(pair))),$(word 2,$(subst _, ,$(pair))))))

top-programs: $(addprefix $(TOP_BUILD)/prog/smt_,$(addsuffix .hex,$(TOP_TP_PAIRS)))

$(foreach pair,$(TOP_TP_PAIRS),$(eval TOP_PROGRAM_tp_$(pair) := smt_$(pair)))
$(foreach pair,$(TOP_TP_PAIRS),$(eval TOP_ARGS_tp_$(pair) := $(TOP_WINDOW_ARGS)))
$(foreach kernel,$(TOP_KERNELS),$(eval TOP_PROGRAM_ipc_$(kernel) := $(kernel)))
$(foreach kernel,$(TOP_KERNELS),$(eval TOP_ARGS_ipc_$(kernel) := $(TOP_WINDOW_ARGS) +HARTS=1))

.PHONY: throughput-runs print-throughput-tests

print-throughput-tests:
	@echo $(TOP_TP_TESTS)

throughput-runs:
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_TP_TESTS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_TP_TESTS))) || true

# Cycle accounting of the pairs in TOP_LOSS_PAIRS over their windows
TOP_LOSS_PAIRS ?= $(TOP_TP_PAIRS)

.PHONY: throughput-loss

throughput-loss:
	@rm -f $(addprefix $(TOP_BUILD)/run/tp_,$(addsuffix .result,$(TOP_LOSS_PAIRS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/tp_,$(addsuffix .result,$(TOP_LOSS_PAIRS))) || true
	@bash dv/scripts/throughput.sh split $(TOP_BUILD)/run $(addprefix tp_,$(TOP_LOSS_PAIRS))
	@bash dv/scripts/throughput.sh loss $(TOP_BUILD)/run $(addprefix tp_,$(TOP_LOSS_PAIRS))

# Single-thread IPC of each kernel over its window, and of wide over its region
ipc:
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_IPC_TESTS) wide))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_IPC_TESTS) wide)) || true
	@bash dv/scripts/throughput.sh ipc $(TOP_BUILD)/run $(TOP_IPC_TESTS)
	@line=$$(grep -m1 '^hart 0 region:' $(TOP_BUILD)/run/wide.log); \
	  echo "  wide, marked region: $${line#hart 0 region: } ($$(cat $(TOP_BUILD)/run/wide.result))"

# Fetch responses in any order, outside test-top until the fetch unit takes
# them
TOP_OOO_TESTS := ooo_isa ooo_sort
TOP_PROGRAM_ooo_isa := isa
TOP_PROGRAM_ooo_sort := sort
TOP_ARGS_ooo_isa := +IFETCH_OOO
TOP_ARGS_ooo_sort := +IFETCH_OOO +IMISS=100

.PHONY: test-fetch-ooo

test-fetch-ooo:
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_OOO_TESTS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_OOO_TESTS))) || true
	@passed=0; failed=0; \
	for test in $(TOP_OOO_TESTS); do \
	  result=$$(cat $(TOP_BUILD)/run/$$test.result 2>/dev/null || echo FAIL); \
	  printf "  %-22s %s\n" $$test $$result; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "fetch-ooo: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Self-test of the shared-region checker on allowed and forbidden outcomes
.PHONY: shared-selftest

shared-selftest:
	@mkdir -p $(TOP_BUILD)
	@echo "shared-selftest: shared-region checker against known outcomes"
	@$(SIM) rtl/bsm_pkg.sv dv/tb/bsm_ref_pkg.sv dv/tb/bsm_shared_selftest.sv $(SIM_TOP) \
	  bsm_shared_selftest $(SIM_SEED) 1 > $(TOP_BUILD)/shared_selftest.log 2>&1 \
	  || (cat $(TOP_BUILD)/shared_selftest.log; exit 1)
	@tail -n 1 $(TOP_BUILD)/shared_selftest.log

test-top: shared-selftest

# Corner cases of the requirements, each run checking its cover point
# (+EXPECT_COVER). The divergence injector raises the report in the cycle in
# which a mispredict of the chosen copy resolves (+DIVERGE=mispredict:t).
TOP_CORNER := mispredict_diverge_t0 mispredict_diverge_t1 diverge_switch_parked rob_cap_parked
TOP_TESTS += $(TOP_CORNER)

$(TOP_BUILD)/prog/diverge_meet.elf: $(TOP_CASES)/diverge_meet.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/diverge_switch_parked.elf: $(TOP_CASES)/diverge_switch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DSWITCH_MODE=MODE_PARKED $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,diverge_meet.hex diverge_switch_parked.hex)

TOP_MEET_ARGS = $(TOP_MODE_LIMIT) +DIVERGE=mispredict:$(1) +DMISS=0 +EXPECT_MEET=$(1) \
                +EXPECT_COVER=c_mispredict_diverge
$(foreach thread,0 1,$(eval TOP_PROGRAM_mispredict_diverge_t$(thread) := diverge_meet))
TOP_ARGS_mispredict_diverge_t0 = $(call TOP_MEET_ARGS,0)
TOP_ARGS_mispredict_diverge_t1 = $(call TOP_MEET_ARGS,1)

# A divergence reported in the stop step of a switch out of redundant mode,
# to split mode and to parked
TOP_ARGS_diverge_switch += +EXPECT_COVER=c_diverge_in_drain
TOP_ARGS_diverge_switch_parked := $(TOP_MODE_LIMIT) +DIVERGE=alu:1 +MODE_AFTER_INJECTION=12:0 \
                                  +DIVERGE_PC=$(call top_symbol,diverge_switch_parked,switch_operand) \
                                  +DSLOW=0:10000010 +DIVERGE_IN_SWITCH +HARTS=1 \
                                  +EXPECT_COVER=c_diverge_in_drain,c_switch_redundant_parked

# Thread 0 at its reorder buffer cap while thread 1 mispredicts, in split mode
# and after thread 1 was parked and started again
TOP_ARGS_flush_rob_cap += +EXPECT_COVER=c_rob_cap_mispredict
TOP_PROGRAM_rob_cap_parked := flush_rob_cap
TOP_ARGS_rob_cap_parked := $(TOP_MODE_VECTOR) +MODE_WRITES=40:0,3000:2 +CAP_COVER=0 \
                           +EXPECT_COVER=c_rob_cap_mispredict,c_switch_both_parked,c_switch_parked_both

# Two bits of one committed map entry (x3, which no program writes after its
# start) upset in copy A and copy B. The injector starts a rebuild at once, and
# the core must stop with a fatal map error of thread 0.
TOP_MAP_FATAL := upset_map_fatal upset_map_fatal_red
TOP_CORNER += $(TOP_MAP_FATAL)
TOP_TESTS += $(TOP_MAP_FATAL)
TOP_MAP_FATAL_ARGS := +UPSETS=1 +UPSET_START=3000 +UPSET_TARGETS=map +UPSET_BOTH_COPIES \
                      +UPSET_BITS=2 +UPSET_COMMITTED_MAP +UPSET_MAP_ENTRY=3 +ALLOW_FAULT_EVENTS \
                      +EXPECT_COVER=c_map_both_copies +MAX_CYCLES=400000
TOP_PROGRAM_upset_map_fatal := smt_sort_crc
TOP_PROGRAM_upset_map_fatal_red := sort
$(foreach test,$(TOP_MAP_FATAL),$(eval TOP_FILES_$(test) = $$(UPSET_SIM_FILES)))
TOP_ARGS_upset_map_fatal := $(TOP_MAP_FATAL_ARGS)
TOP_ARGS_upset_map_fatal_red := $(TOP_MAP_FATAL_ARGS) $(TOP_MODE_VECTOR) +MODE_WRITES=40:3 +HARTS=1

# MODE written 1 to 12 cycles after an injected divergence (the write is
# accepted one cycle after the given delay). The drain flush may remove the
# diverging pair before its compare, or the pair diverges and the switch waits
# for its replay, and the mode model accepts both.
TOP_MODE_AFTER_STEPS := 0 1 2 3 4 5 6 7 8 9 10 11
TOP_CORNER += $(addprefix diverge_mode_after_,$(TOP_MODE_AFTER_STEPS))
TOP_TESTS += $(addprefix diverge_mode_after_,$(TOP_MODE_AFTER_STEPS))
$(foreach step,$(TOP_MODE_AFTER_STEPS),$(eval TOP_PROGRAM_diverge_mode_after_$(step) := diverge_loop))
$(foreach step,$(TOP_MODE_AFTER_STEPS),$(eval TOP_ARGS_diverge_mode_after_$(step) = +DIVERGE=alu:1 \
  $$(TOP_MODE_AFTER) +MODE_AFTER_INJECTION=$(step):2))

# Interrupts that rise while an AMO, LR, SC, CSR read, fence or mret waits at
# the head, with every data access and fetch missing, in split and redundant
# mode. The scoreboard checks the interrupt bound and the commit monitor that
# the pair traps at one instruction.
TOP_IRQ_REFETCH := irq_refetch irq_refetch_red
TOP_TESTS += $(TOP_IRQ_REFETCH)

$(TOP_BUILD)/prog/irq_refetch.elf: $(TOP_CASES)/irq_refetch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/irq_refetch_red.elf: $(TOP_CASES)/irq_refetch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_IRQ_REFETCH)))

TOP_IRQ_REFETCH_ARGS := +DMISS=1000 +IMISS=1000 +MAX_CYCLES=1500000
TOP_ARGS_irq_refetch := $(TOP_IRQ_REFETCH_ARGS)
TOP_ARGS_irq_refetch_red := $(TOP_IRQ_REFETCH_ARGS) +EXPECT_COVER=c_irq_pair

# The runs of the blocks above join top-runs, whose list was read earlier
top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_CORNER) $(TOP_IRQ_REFETCH)))

# Interrupts pending through a mode switch or a replay, and interrupt latency
#
# The testbench raises lines in the cycle after an accepted MODE write
# (+IRQ_AT_MODE_WRITE=value:lines) or a given number of cycles after the first
# replay event (+IRQ_AT_REPLAY=cycles:lines). An interrupt raised at a switch
# waits through it and must be taken by its owner in the new configuration:
# thread 0's timer by the pair after a switch to redundant mode, and after a
# switch to split mode thread 0's by thread 0 and hart 1's once hart 1 enables
# it after its restart. The latency runs raise thread 0's timer, software and
# external lines in turn (+IRQ_PACE=10) while the loop divides, each after
# the previous handler has returned and at times drawn from the run's seed.
# Every interrupt must reach the fetch request of its vector within 70 cycles
# (+IRQ_BOUND): two synchronizer cycles, 64 from mip and the restart request.
TOP_IRQ_PENDING := switch_irq_pending switch_irq_pending_split
TOP_IRQ_REPLAY_STEPS := 0 1 2 3
TOP_IRQ_REPLAY := $(addprefix diverge_irq_,$(TOP_IRQ_REPLAY_STEPS))
TOP_IRQ_LATENCY_SEEDS := 1 2 3 4 5 6 7 8
TOP_IRQ_LATENCY := $(addprefix irq_latency_div_,$(TOP_IRQ_LATENCY_SEEDS)) \
                   $(addprefix irq_latency_div_red_,$(TOP_IRQ_LATENCY_SEEDS))
TOP_TESTS += $(TOP_IRQ_PENDING) $(TOP_IRQ_REPLAY) $(TOP_IRQ_LATENCY)

$(TOP_BUILD)/prog/switch_irq_pending.elf: $(TOP_CASES)/switch_irq_pending.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/switch_irq_pending_split.elf: $(TOP_CASES)/switch_irq_pending.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DTO_SPLIT $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/diverge_irq.elf: $(TOP_CASES)/diverge_loop.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DIRQ_ENABLE $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/irq_latency_div.elf: $(TOP_CASES)/irq_latency_div.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/irq_latency_div_red.elf: $(TOP_CASES)/irq_latency_div.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_IRQ_PENDING) diverge_irq \
    irq_latency_div irq_latency_div_red) diverge_irq.elf)

TOP_IRQ_BOUND := +IRQ_BOUND=70
TOP_ARGS_switch_irq_pending := $(TOP_MODE_LIMIT) $(TOP_IRQ_BOUND) +IRQ_AT_MODE_WRITE=3:1 \
                               +EXPECT_COVER=c_irq_pair
TOP_ARGS_switch_irq_pending_split := $(TOP_MODE_LIMIT) $(TOP_IRQ_BOUND) +IRQ_AT_MODE_WRITE=2:9
$(foreach step,$(TOP_IRQ_REPLAY_STEPS),$(eval TOP_PROGRAM_diverge_irq_$(step) := diverge_irq))
$(foreach step,$(TOP_IRQ_REPLAY_STEPS),$(eval TOP_ARGS_diverge_irq_$(step) = +DIVERGE=alu:1 \
  +DIVERGE_AFTER=1500 +DIVERGE_FROM=$$(call top_symbol,diverge_irq,work_begin) \
  +DIVERGE_TO=$$(call top_symbol,diverge_irq,work_end) $(TOP_MODE_LIMIT) $(TOP_IRQ_BOUND) \
  +IRQ_AT_REPLAY=$(step):1 +EXPECT_COVER=c_irq_pair))
$(foreach seed,$(TOP_IRQ_LATENCY_SEEDS),$(eval TOP_PROGRAM_irq_latency_div_$(seed) := irq_latency_div))
$(foreach seed,$(TOP_IRQ_LATENCY_SEEDS),$(eval TOP_PROGRAM_irq_latency_div_red_$(seed) := \
  irq_latency_div_red))
$(foreach test,$(TOP_IRQ_LATENCY),$(eval TOP_SEED_$(test) := $(lastword $(subst _, ,$(test)))))
TOP_IRQ_PACE_ARGS := $(TOP_MODE_LIMIT) $(TOP_IRQ_BOUND) +IRQ_PACE=10
$(foreach seed,$(TOP_IRQ_LATENCY_SEEDS),$(eval TOP_ARGS_irq_latency_div_$(seed) := $(TOP_IRQ_PACE_ARGS)))
$(foreach seed,$(TOP_IRQ_LATENCY_SEEDS),$(eval TOP_ARGS_irq_latency_div_red_$(seed) := \
  $(TOP_IRQ_PACE_ARGS) +EXPECT_COVER=c_irq_pair))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_IRQ_PENDING) $(TOP_IRQ_REPLAY) \
  $(TOP_IRQ_LATENCY)))

# Recoveries while a performed access waits for its response, each kind in
# split and redundant mode. The flush must come at once and keep only the
# access, fetch restarts behind it within the replay bound, and the rebuild
# starts only after the access has retired or trapped (+RECOVER_KEPT). Every
# restart request of every thread is held to the bound (+RESTART_BOUND).
TOP_KEPT_KINDS := amo sc device_store device_load amo_error device_error
TOP_KEPT_RUNS := sc device_store device_load amo_error device_error
TOP_KEPT := $(addprefix recover_kept_,$(TOP_KEPT_RUNS) $(addsuffix _red,$(TOP_KEPT_RUNS))) \
            recover_kept_pair_upset
TOP_TESTS += $(TOP_KEPT)

$(TOP_BUILD)/prog/recover_kept_%_red.elf: $(TOP_CASES)/recover_kept.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT -DACCESS_$$(echo $* | tr a-z A-Z) $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/recover_kept_%.elf: $(TOP_CASES)/recover_kept.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DACCESS_$$(echo $* | tr a-z A-Z) $(TOP_CASES)/crt0.S $< -o $@

# The images are listed with their ELF files, which the symbol lookups read
TOP_KEPT_PROGRAMS := $(addprefix recover_kept_,$(TOP_KEPT_KINDS) $(addsuffix _red,$(TOP_KEPT_KINDS)))
top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_KEPT_PROGRAMS)) \
    $(addsuffix .elf,$(TOP_KEPT_PROGRAMS)))

# The address that each kind makes answer late, for the hart that sends it
TOP_KEPT_SLOW_sc = $(call top_symbol,$(1),kept_shared)
TOP_KEPT_SLOW_amo = $(call top_symbol,$(1),kept_target)
TOP_KEPT_SLOW_device_store = 10000048
TOP_KEPT_SLOW_device_load = 10000010
TOP_KEPT_SLOW_amo_error = 20000000
TOP_KEPT_SLOW_device_error = 10000060
TOP_KEPT_AT_sc := sc
TOP_KEPT_AT_amo := amo
TOP_KEPT_AT_device_store := device_store
TOP_KEPT_AT_device_load := device_load
TOP_KEPT_AT_amo_error := amo
TOP_KEPT_AT_device_error := device
TOP_KEPT_ARGS = +RECOVER_AT=$(TOP_KEPT_AT_$(1)) +RECOVER_KEPT +RESTART_BOUND +ALLOW_FAULT_EVENTS \
                +DMISS=0 +DSLOW=0:$(call TOP_KEPT_SLOW_$(1),recover_kept_$(1)$(2))
$(foreach kind,$(TOP_KEPT_RUNS),$(eval TOP_ARGS_recover_kept_$(kind) = \
  $$(call TOP_KEPT_ARGS,$(kind),)))
$(foreach kind,$(TOP_KEPT_RUNS),$(eval TOP_ARGS_recover_kept_$(kind)_red = \
  $$(call TOP_KEPT_ARGS,$(kind),_red) $$(TOP_MODE_LIMIT)))

# A map error of the pair, detected eight cycles after its AMO was accepted
TOP_PROGRAM_recover_kept_pair_upset := recover_kept_amo_red
TOP_ARGS_recover_kept_pair_upset = $(call TOP_KEPT_ARGS,amo,_red) $(TOP_MODE_LIMIT) \
                                   +RECOVER_SOURCE=rename +RECOVER_DELAY=8

# Back-to-back recoveries at AMOs in a row, with every fetch missing, so that
# each restart request misses too. A kept AMO must retire without its refetch.
TOP_KEPT_CHAIN := recover_kept_chain recover_kept_chain_red
TOP_TESTS += $(TOP_KEPT_CHAIN)
TOP_PROGRAM_recover_kept_chain := recover_kept_amo
TOP_PROGRAM_recover_kept_chain_red := recover_kept_amo_red
TOP_ARGS_recover_kept_chain = $(call TOP_KEPT_ARGS,amo,) +IMISS=1000 +MAX_CYCLES=400000
TOP_ARGS_recover_kept_chain_red = $(call TOP_KEPT_ARGS,amo,_red) +IMISS=1000 +MAX_CYCLES=400000

# An upset of the reorder-buffer entry of an AMO that a recovery keeps, two
# cycles after the recovery. The access retires from its protected copy, so
# the state must match the reference model.
TOP_KEPT_UPSET := upset_kept_amo upset_kept_amo_red
TOP_TESTS += $(TOP_KEPT_UPSET)
TOP_PROGRAM_upset_kept_amo := recover_kept_amo
TOP_PROGRAM_upset_kept_amo_red := recover_kept_amo_red
$(foreach test,$(TOP_KEPT_UPSET),$(eval TOP_FILES_$(test) = $$(UPSET_SIM_FILES)))
TOP_ARGS_upset_kept_amo = $(call TOP_KEPT_ARGS,amo,) +UPSET_KEPT_AMO=2
TOP_ARGS_upset_kept_amo_red = $(call TOP_KEPT_ARGS,amo,_red) $(TOP_MODE_LIMIT) +UPSET_KEPT_AMO=2

# Upsets of the SECDED copy of a kept AMO's retirement fields, eight cycles
# after the acceptance, while the response is outstanding. One bit is
# corrected and reported when the access retires, in turn in each copy of a
# pair. Two bits in the third kept AMO, in thread 0's copy, stop the core
# at the access, and the AMO's response then arrives after the stop.
TOP_KEPT_COPY := upset_kept_copy upset_kept_copy_red upset_kept_copy_fatal \
                 upset_kept_copy_fatal_red
TOP_TESTS += $(TOP_KEPT_COPY)
TOP_PROGRAM_upset_kept_copy := recover_kept_amo
TOP_PROGRAM_upset_kept_copy_red := recover_kept_amo_red
TOP_PROGRAM_upset_kept_copy_fatal := recover_kept_amo
TOP_PROGRAM_upset_kept_copy_fatal_red := recover_kept_amo_red
TOP_KEPT_COPY_ARGS := +UPSET_KEPT_COPY=8 +EXPECT_EVENTS=1
TOP_KEPT_FATAL_ARGS := +UPSET_KEPT_COPY=8 +UPSET_KEPT_BITS=2 +UPSET_KEPT_SKIP=2
TOP_ARGS_upset_kept_copy = $(call TOP_KEPT_ARGS,amo,) $(TOP_KEPT_COPY_ARGS)
TOP_ARGS_upset_kept_copy_red = $(call TOP_KEPT_ARGS,amo,_red) $(TOP_MODE_LIMIT) $(TOP_KEPT_COPY_ARGS)
TOP_ARGS_upset_kept_copy_fatal = $(call TOP_KEPT_ARGS,amo,) $(TOP_KEPT_FATAL_ARGS)
TOP_ARGS_upset_kept_copy_fatal_red = $(call TOP_KEPT_ARGS,amo,_red) $(TOP_MODE_LIMIT) \
                                      $(TOP_KEPT_FATAL_ARGS)

# Thread 0 restarts on a hit and detects again at its first retirement, four
# times in a row, while every fetch of thread 1 misses
TOP_RESTART_IDS := recover_restart_ids
TOP_TESTS += $(TOP_RESTART_IDS)
TOP_PROGRAM_recover_restart_ids := recover_restart_ids
TOP_ARGS_recover_restart_ids := +RECOVER_CHAIN=4 +RECOVER_START=400 +RESTART_BOUND \
                                +ALLOW_FAULT_EVENTS +IMISS_T0=0 +IMISS_T1=1000

$(TOP_BUILD)/prog/recover_restart_ids.elf: $(TOP_CASES)/recover_kept.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DACCESS_AMO -DROUNDS=40 $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/recover_restart_ids,.hex .elf)

# The same with each recovery raised while a restart request of thread 1,
# sent after the refetch of a CSR read, waits for its answer
TOP_RESTART_IDS += recover_restart_busy
TOP_TESTS += recover_restart_busy
TOP_ARGS_recover_restart_busy := $(TOP_ARGS_recover_restart_ids) +RECOVER_ON_RESTART

$(TOP_BUILD)/prog/recover_restart_busy.elf: $(TOP_CASES)/recover_kept.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DACCESS_AMO -DROUNDS=40 -DHART1_REFETCH $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/recover_restart_busy,.hex .elf)

# A switch out of redundant mode requested before a divergence that repeats
# at every replay, with every fetch missing, so that each restart request
# misses. The drain must not start again before the replayed pair is
# compared, and the pair must end fatal in redundant mode.
TOP_SWITCH_FATAL := diverge_switch_fatal diverge_parked_fatal
TOP_TESTS += $(TOP_SWITCH_FATAL)
TOP_PROGRAM_diverge_switch_fatal := diverge_switch
TOP_PROGRAM_diverge_parked_fatal := diverge_switch_parked
TOP_SWITCH_FATAL_ARGS = +MAX_CYCLES=400000 +DIVERGE=alu:1:persistent +DSLOW=0:10000010 \
                        +DIVERGE_PC=$(call top_symbol,$(1),switch_operand) +DIVERGE_IN_SWITCH \
                        +IMISS=1000 +DMISS_LATENCY=100 +RESTART_BOUND +EXPECT_COVER=c_diverge_in_drain
TOP_ARGS_diverge_switch_fatal = $(call TOP_SWITCH_FATAL_ARGS,diverge_switch) \
                                +MODE_AFTER_INJECTION=60:2
TOP_ARGS_diverge_parked_fatal = $(call TOP_SWITCH_FATAL_ARGS,diverge_switch_parked) \
                                       +MODE_AFTER_INJECTION=60:0 +HARTS=1

# A switch to split mode written 12 cycles after a persistent divergence is
# injected, with every fetch missing. The drain may remove the diverged pair
# before its first compare, or the pair is compared and the core stops.
TOP_SWITCH_ESCAPE := diverge_switch_escape
TOP_TESTS += $(TOP_SWITCH_ESCAPE)
TOP_PROGRAM_diverge_switch_escape := diverge_switch
TOP_ARGS_diverge_switch_escape = +MAX_CYCLES=400000 +DIVERGE=alu:1:persistent +DSLOW=0:10000010 \
                                 +DIVERGE_PC=$(call top_symbol,diverge_switch,switch_operand) \
                                 +IMISS=1000 +DMISS_LATENCY=100 +MODE_AFTER_INJECTION=12:2

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_KEPT) $(TOP_KEPT_CHAIN) \
  $(TOP_KEPT_UPSET) $(TOP_KEPT_COPY) $(TOP_RESTART_IDS) $(TOP_SWITCH_FATAL) $(TOP_SWITCH_ESCAPE)))

# Interrupts at a refetch, one run per kind in each mode. The head monitor
# requires an interrupt pending while an instruction of the kind waits at the
# head (+IRQ_AT_HEAD).
TOP_IRQ_KINDS := amo lr sc csr fence mret
TOP_IRQ_KIND_NUMBER_amo := 1
TOP_IRQ_KIND_NUMBER_lr := 2
TOP_IRQ_KIND_NUMBER_sc := 3
TOP_IRQ_KIND_NUMBER_csr := 4
TOP_IRQ_KIND_NUMBER_fence := 5
TOP_IRQ_KIND_NUMBER_mret := 6
TOP_IRQ_KIND_TESTS := $(addprefix irq_refetch_,$(TOP_IRQ_KINDS) $(addsuffix _red,$(TOP_IRQ_KINDS)))
TOP_TESTS += $(TOP_IRQ_KIND_TESTS)

$(TOP_BUILD)/prog/irq_refetch_%_red.elf: $(TOP_CASES)/irq_refetch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT -DONLY_KIND=$(TOP_IRQ_KIND_NUMBER_$*) $(TOP_CASES)/crt0.S $< \
	  -o $@

$(TOP_BUILD)/prog/irq_refetch_%.elf: $(TOP_CASES)/irq_refetch.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DONLY_KIND=$(TOP_IRQ_KIND_NUMBER_$*) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_IRQ_KIND_TESTS)) \
    $(addsuffix .elf,$(TOP_IRQ_KIND_TESTS)))

TOP_ARGS_irq_refetch += +IRQ_AT_HEAD=amo,lr,sc,csr,fence,mret
TOP_ARGS_irq_refetch_red += +IRQ_AT_HEAD=amo,lr,sc,csr,fence,mret
$(foreach kind,$(TOP_IRQ_KINDS),$(eval TOP_ARGS_irq_refetch_$(kind) := $(TOP_IRQ_REFETCH_ARGS) \
  +IRQ_AT_HEAD=$(kind)))
$(foreach kind,$(TOP_IRQ_KINDS),$(eval TOP_ARGS_irq_refetch_$(kind)_red := $(TOP_IRQ_REFETCH_ARGS) \
  +IRQ_AT_HEAD=$(kind) +EXPECT_COVER=c_irq_pair))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_IRQ_KIND_TESTS)))

# Interrupts against a performed access, in split and redundant mode. Each
# round arms the external interrupt one cycle later than the last, across
# the cycle in which a device load, a device store, an AMO or an SC enters
# the data port, and the access answers 30 cycles after acceptance. Every
# access must reach the port once, and an interrupt that meets it must wait
# for its retirement (+IRQ_ACCESS).
TOP_IRQ_ACCESS_SPLIT := irq_device irq_device_store irq_device_amo irq_device_sc
TOP_IRQ_ACCESS := $(foreach run,$(TOP_IRQ_ACCESS_SPLIT),$(run) $(run)_red)
TOP_TESTS += $(TOP_IRQ_ACCESS)

TOP_IRQ_ACCESS_FLAGS_irq_device :=
TOP_IRQ_ACCESS_FLAGS_irq_device_store := -DACCESS_STORE
TOP_IRQ_ACCESS_FLAGS_irq_device_amo := -DACCESS_AMO
TOP_IRQ_ACCESS_FLAGS_irq_device_sc := -DACCESS_SC
$(foreach run,$(TOP_IRQ_ACCESS_SPLIT),$(eval TOP_IRQ_ACCESS_FLAGS_$(run)_red := -DREDUNDANT \
  $(TOP_IRQ_ACCESS_FLAGS_$(run))))

$(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(TOP_IRQ_ACCESS))): $(TOP_BUILD)/prog/%.elf: \
    $(TOP_CASES)/irq_device.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_IRQ_ACCESS_FLAGS_$*) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_IRQ_ACCESS)) \
    $(addsuffix .elf,$(TOP_IRQ_ACCESS)))

# The doubleword that each access reaches, which answers late for hart 0
TOP_IRQ_ACCESS_TARGET_irq_device = 10000010
TOP_IRQ_ACCESS_TARGET_irq_device_store = 10000048
TOP_IRQ_ACCESS_TARGET_irq_device_amo = $(call top_symbol,$(1),access_target)
TOP_IRQ_ACCESS_TARGET_irq_device_sc = $(call top_symbol,$(1),access_target)
TOP_IRQ_ACCESS_ARGS = +DSLOW=0:$(2) \
                      +IRQ_ACCESS=$(call top_symbol,$(1),raced_access):$(2) \
                      +IRQ_ACCESS_COUNT=$(call top_symbol,$(1),access_counts)
$(foreach run,$(TOP_IRQ_ACCESS_SPLIT),$(eval TOP_ARGS_$(run) = \
  $$(call TOP_IRQ_ACCESS_ARGS,$(run),$$(call TOP_IRQ_ACCESS_TARGET_$(run),$(run)))))
$(foreach run,$(TOP_IRQ_ACCESS_SPLIT),$(eval TOP_ARGS_$(run)_red = \
  $$(call TOP_IRQ_ACCESS_ARGS,$(run)_red,$$(call TOP_IRQ_ACCESS_TARGET_$(run),$(run)_red))))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_IRQ_ACCESS)))

# Interrupt latency behind runs of device accesses, in split and redundant
# mode: four counter loads, four stores and five loads whose indirect jumps
# mispredict on every pass (MISPREDICT). Every access answers exactly 30
# cycles after acceptance (+DSLOW_EXACT), and each of the eight interrupts
# raised at random cycles must reach the fetch of its vector within the bound.
TOP_IRQ_RUN_PROGRAMS := irq_device_run irq_device_run_store irq_device_run_steer
TOP_IRQ_RUN_PROGRAMS += $(addsuffix _red,$(TOP_IRQ_RUN_PROGRAMS))
TOP_IRQ_RUN_SEEDS := 2 6 16
TOP_IRQ_RUN := $(foreach program,$(TOP_IRQ_RUN_PROGRAMS),$(addprefix $(program)_,$(TOP_IRQ_RUN_SEEDS)))
TOP_TESTS += $(TOP_IRQ_RUN)

# The pair's divide chains of the jumps are one and two additions longer
TOP_IRQ_RUN_FLAGS_irq_device_run :=
TOP_IRQ_RUN_FLAGS_irq_device_run_store := -DACCESS_STORE
TOP_IRQ_RUN_FLAGS_irq_device_run_steer := -DMISPREDICT
TOP_IRQ_RUN_FLAGS_irq_device_run_red := -DREDUNDANT
TOP_IRQ_RUN_FLAGS_irq_device_run_store_red := -DREDUNDANT -DACCESS_STORE
TOP_IRQ_RUN_FLAGS_irq_device_run_steer_red := -DREDUNDANT -DMISPREDICT -DCHAIN_A=1 -DCHAIN_B=2

$(addprefix $(TOP_BUILD)/prog/,$(addsuffix .elf,$(TOP_IRQ_RUN_PROGRAMS))): $(TOP_BUILD)/prog/%.elf: \
    $(TOP_CASES)/irq_device_run.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_IRQ_RUN_FLAGS_$*) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_IRQ_RUN_PROGRAMS)))

# The doubleword that the accesses reach, late for both harts
TOP_IRQ_RUN_TARGET_irq_device_run := 10000010
TOP_IRQ_RUN_TARGET_irq_device_run_store := 10000048
TOP_IRQ_RUN_TARGET_irq_device_run_steer := 10000010
TOP_IRQ_RUN_ARGS = $(TOP_MODE_LIMIT) $(TOP_IRQ_BOUND) +IRQ_PACE=8 +DMISS_LATENCY=30 +DSLOW_EXACT \
                   +DSLOW=0:$(1),1:$(1)
$(foreach program,$(TOP_IRQ_RUN_PROGRAMS),$(foreach seed,$(TOP_IRQ_RUN_SEEDS),$(eval \
  TOP_PROGRAM_$(program)_$(seed) := $(program))))
$(foreach test,$(TOP_IRQ_RUN),$(eval TOP_SEED_$(test) := $(lastword $(subst _, ,$(test)))))
$(foreach program,$(filter-out %_red,$(TOP_IRQ_RUN_PROGRAMS)),$(foreach seed,$(TOP_IRQ_RUN_SEEDS),$(eval \
  TOP_ARGS_$(program)_$(seed) := $(call TOP_IRQ_RUN_ARGS,$(TOP_IRQ_RUN_TARGET_$(program))))))
$(foreach program,$(filter-out %_red,$(TOP_IRQ_RUN_PROGRAMS)),$(foreach seed,$(TOP_IRQ_RUN_SEEDS),$(eval \
  TOP_ARGS_$(program)_red_$(seed) := $(call TOP_IRQ_RUN_ARGS,$(TOP_IRQ_RUN_TARGET_$(program))) \
  +EXPECT_COVER=c_irq_pair)))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_IRQ_RUN)))

# Corner cover points that these runs reach, required from now on, so that
# make test-top and the coverage set both check them. The coverage set keeps
# upset_map_both for the map point, because the rename checker, bound in
# every coverage run, flags the committed entry of upset_map_fatal that is bad
# in both copies before the fatal stop.
TOP_ARGS_diverge_pair_lrsc += +EXPECT_COVER=c_lrsc_replay
TOP_ARGS_switch_irq_redundant += +EXPECT_COVER=c_irq_pair
TOP_ARGS_upset_map_both += +EXPECT_COVER=c_map_both_copies
TOP_ARGS_upset_map_both_red += +EXPECT_COVER=c_map_both_copies

# A kept AMO whose error response arrives in the cycle of the recovery's
# detection, so that its trap flush comes while a restart request waits. The
# fetch port stalls at random, which holds the restart requests back. Each run
# needs at least one trap flush that meets a waiting restart
# (+RECOVER_TRAP_WAITING).
TOP_TRAP_RESTART := recover_trap_restart recover_trap_restart_red
TOP_TESTS += $(TOP_TRAP_RESTART)

$(TOP_BUILD)/prog/recover_trap_restart.elf: $(TOP_CASES)/recover_kept.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DACCESS_AMO_ERROR -DROUNDS=32 $(TOP_CASES)/crt0.S $< -o $@

$(TOP_BUILD)/prog/recover_trap_restart_red.elf: $(TOP_CASES)/recover_kept.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) -DREDUNDANT -DACCESS_AMO_ERROR -DROUNDS=32 $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(addprefix $(TOP_BUILD)/prog/,$(addsuffix .hex,$(TOP_TRAP_RESTART)))

TOP_TRAP_RESTART_ARGS := $(call TOP_KEPT_ARGS,amo_error,) +RECOVER_DELAY=30 +IBACKPRESSURE=500 \
                         +RECOVER_TRAP_WAITING
TOP_ARGS_recover_trap_restart := $(TOP_TRAP_RESTART_ARGS)
TOP_ARGS_recover_trap_restart_red := $(TOP_TRAP_RESTART_ARGS) $(TOP_MODE_LIMIT)

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_TRAP_RESTART)))

# Fetch port under load. A fifth of all fetches miss on a kernel pair and on
# a redundant kernel, and every redundant-mode retirement of each copy must
# come from a block that its own thread fetched (+FETCH_STREAM).
TOP_FETCH_LOAD := imiss_sort_crc imiss_matmul_listwalk imiss_red_sort imiss_red_random
TOP_TESTS += $(TOP_FETCH_LOAD)
TOP_PROGRAM_imiss_sort_crc := smt_sort_crc
TOP_PROGRAM_imiss_matmul_listwalk := smt_matmul_listwalk
TOP_PROGRAM_imiss_red_sort := red_sort
TOP_PROGRAM_imiss_red_random := random_3
TOP_ARGS_imiss_sort_crc := +IMISS=200 +MAX_CYCLES=1000000
TOP_ARGS_imiss_matmul_listwalk := +IMISS=200 +IBACKPRESSURE=100 +MAX_CYCLES=1000000
TOP_ARGS_imiss_red_sort := +IMISS=200 +FETCH_STREAM +MAX_CYCLES=1000000
TOP_ARGS_imiss_red_random := $(TOP_MODE_VECTOR) +MODE_WRITES=40:3 +HARTS=1 +IMISS=200 \
                             +IBACKPRESSURE=100 +FETCH_STREAM

# Mode switches while fetch misses are outstanding. Every fetch misses, and
# at least one switch must meet a request that has not been answered.
TOP_FETCH_SWITCH := switch_fetch_miss switch_traffic_fetch_miss
TOP_TESTS += $(TOP_FETCH_SWITCH)
TOP_PROGRAM_switch_fetch_miss := switch_back_to_back
TOP_PROGRAM_switch_traffic_fetch_miss := switch_traffic
TOP_ARGS_switch_fetch_miss := +IMISS=1000 +FETCH_STREAM +SWITCH_FETCH_MISS +MAX_CYCLES=200000
TOP_ARGS_switch_traffic_fetch_miss := +IMISS=500 +DMISS=300 +IBACKPRESSURE=100 +FETCH_STREAM \
                                      +SWITCH_FETCH_MISS +MAX_CYCLES=200000

# Recoveries raised while a thread has every sequential fetch slot
# outstanding, every fetch missing, with the bound checked for every restart
TOP_FETCH_FULL := recover_fetch_full recover_fetch_full_red
TOP_TESTS += $(TOP_FETCH_FULL)
TOP_PROGRAM_recover_fetch_full := recover_restart_ids
TOP_PROGRAM_recover_fetch_full_red := recover_kept_amo_red
TOP_FETCH_FULL_ARGS := +RECOVER_CHAIN=8 +RECOVER_START=400 +RECOVER_ON_FETCH=full +RESTART_BOUND \
                       +RESTART_MET=full +ALLOW_FAULT_EVENTS +IMISS=1000 +MAX_CYCLES=600000
TOP_ARGS_recover_fetch_full := $(TOP_FETCH_FULL_ARGS)
TOP_ARGS_recover_fetch_full_red := $(TOP_FETCH_FULL_ARGS) +FETCH_STREAM

# Recoveries raised while the restart request of a refetch or an interrupt
# still misses, on the program whose interrupts meet CSR reads at the head.
# Both kinds must be met, and every restart is held to the bound.
TOP_FLUSH_MISS := recover_flush_miss recover_flush_miss_red
TOP_TESTS += $(TOP_FLUSH_MISS)
TOP_PROGRAM_recover_flush_miss := irq_refetch_csr
TOP_PROGRAM_recover_flush_miss_red := irq_refetch_csr_red
TOP_FLUSH_MISS_ARGS := $(TOP_IRQ_REFETCH_ARGS) +RECOVER_CHAIN=16 +RECOVER_START=400 \
                           +RECOVER_ON_FETCH=restart +RESTART_BOUND +RESTART_MET=refetch,interrupt,both \
                           +ALLOW_FAULT_EVENTS
TOP_ARGS_recover_flush_miss := $(TOP_FLUSH_MISS_ARGS)
TOP_ARGS_recover_flush_miss_red := $(TOP_FLUSH_MISS_ARGS) +FETCH_STREAM

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_FETCH_LOAD) $(TOP_FETCH_SWITCH) \
  $(TOP_FETCH_FULL) $(TOP_FLUSH_MISS)))

# Fetch block alignment. Each program enters blocks at every slot, leaves
# them at every later slot and checks a sum of the landings on its path. An
# image holds one program for each hart, so that the harts run different
# code in split mode. Hart 0's program runs alone as the pair in redundant
# mode, each copy checked against its own fetch answers.
TOP_ALIGN_PROGRAMS := branch call jal stream error
TOP_ALIGN_HART1_branch := call
TOP_ALIGN_HART1_call := branch
TOP_ALIGN_HART1_jal := stream
TOP_ALIGN_HART1_stream := jal
TOP_ALIGN_HART1_error := branch
TOP_ALIGN_SEEDS := 1 2
TOP_ALIGN_SEEDS_stream := 1 2 3
top_align_seeds = $(or $(TOP_ALIGN_SEEDS_$(1)),$(TOP_ALIGN_SEEDS))
TOP_ALIGN := $(foreach program,$(TOP_ALIGN_PROGRAMS),$(foreach seed,$(call top_align_seeds,$(program)), \
  fetch_align_$(program)_$(seed) fetch_align_$(program)_red_$(seed)))
TOP_TESTS += $(TOP_ALIGN)

$(TOP_BUILD)/obj/fetch_align_%.hart0.o: $(TOP_CASES)/fetch_align_%.S $(TOP_CASES)/fetch_align.h \
    $(TOP_CASES)/bsm_test.h
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_ARCH) -I$(TOP_CASES) -c $< -o $@

$(TOP_BUILD)/obj/fetch_align_%.hart1.o: $(TOP_CASES)/fetch_align_%.S $(TOP_CASES)/fetch_align.h \
    $(TOP_CASES)/bsm_test.h
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_ARCH) -I$(TOP_CASES) -DHART=1 -c $< -o $@

define top_align_image
$(TOP_BUILD)/prog/fetch_align_$(1).elf: $(TOP_BUILD)/obj/fetch_align_$(1).hart0.o \
    $(TOP_BUILD)/obj/fetch_align_$(2).hart1.o $(TOP_STARTUP)
	@mkdir -p $$(dir $$@)
	$$(TOP_CC) $$(TOP_LDFLAGS) $$(TOP_CASES)/crt0.S $$(filter %.o,$$^) -o $$@
endef
$(foreach program,$(TOP_ALIGN_PROGRAMS),$(eval $(call top_align_image,$(program),$(TOP_ALIGN_HART1_$(program)))))

top-programs: $(addprefix $(TOP_BUILD)/prog/fetch_align_,$(addsuffix .hex,$(TOP_ALIGN_PROGRAMS)))

# A fifth of all fetches miss, and the fetch port stalls in a tenth of all
# cycles on the stream program
TOP_ALIGN_ARGS := +IMISS=200
TOP_ALIGN_ARGS_stream := +IMISS=300 +IBACKPRESSURE=100
TOP_ALIGN_RED_ARGS := $(TOP_MODE_VECTOR) +MODE_WRITES=40:3 +HARTS=1 +FETCH_STREAM
$(foreach program,$(TOP_ALIGN_PROGRAMS),$(foreach seed,$(call top_align_seeds,$(program)),$(eval \
  TOP_PROGRAM_fetch_align_$(program)_$(seed) := fetch_align_$(program))$(eval \
  TOP_PROGRAM_fetch_align_$(program)_red_$(seed) := fetch_align_$(program))$(eval \
  TOP_SEED_fetch_align_$(program)_$(seed) := $(seed))$(eval \
  TOP_SEED_fetch_align_$(program)_red_$(seed) := $(seed))$(eval \
  TOP_ARGS_fetch_align_$(program)_$(seed) := $(or $(TOP_ALIGN_ARGS_$(program)),$(TOP_ALIGN_ARGS)))$(eval \
  TOP_ARGS_fetch_align_$(program)_red_$(seed) := $(or $(TOP_ALIGN_ARGS_$(program)),$(TOP_ALIGN_ARGS)) \
  $(TOP_ALIGN_RED_ARGS))))

top-runs: $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_ALIGN)))

# The fetch port runs alone, for a change of the fetch unit or its model
TOP_FETCH_RUNS := $(TOP_FETCH_LOAD) $(TOP_FETCH_SWITCH) $(TOP_FETCH_FULL) $(TOP_FLUSH_MISS) $(TOP_ALIGN)

.PHONY: test-fetch-port

test-fetch-port:
	@rm -f $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(TOP_FETCH_RUNS)))
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) top-programs
	@$(MAKE) --no-print-directory $(call sub_jobs,$(TOP_JOBS)) -k \
	  $(addprefix $(TOP_BUILD)/run/,$(addsuffix .result,$(call top_longest_first,$(TOP_FETCH_RUNS)))) || true
	@passed=0; failed=0; known=0; \
	for test in $(TOP_FETCH_RUNS); do \
	  result=$$(cat $(TOP_BUILD)/run/$$test.result 2>/dev/null || echo FAIL); \
	  note=""; \
	  case " $(TOP_KNOWN_ISSUES) " in *" $$test "*) note=" (known issue)";; esac; \
	  printf "  %-28s %s%s\n" $$test $$result "$$note"; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  elif [ -n "$$note" ]; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "fetch-port: $$known known issues failed, $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Store pairs that retire in consecutive groups in redundant mode, the second
# compared from the store queue's second view. diverge_store_pairs flips the
# data of thread 1's second store once as it executes, so the comparator must
# report a store divergence on it and the replay must then pass.
TOP_STORE_PAIRS := red_store_pairs diverge_store_pairs
TOP_TESTS += $(TOP_STORE_PAIRS)

$(TOP_BUILD)/prog/red_store_pairs.elf: $(TOP_CASES)/red_store_pairs.S $(TOP_MODE_STARTUP)
	@mkdir -p $(dir $@)
	$(TOP_CC) $(TOP_LDFLAGS) $(TOP_CASES)/crt0.S $< -o $@

top-programs: $(TOP_BUILD)/prog/red_store_pairs.hex

TOP_ARGS_red_store_pairs := $(TOP_MODE_LIMIT) +STORE_PAIRS_B2B=500
TOP_PROGRAM_diverge_store_pairs := red_store_pairs
TOP_ARGS_diverge_store_pairs := $(TOP_MODE_LIMIT) +STORE_PAIRS_B2B=500 \
                                +DIVERGE=storedata:1 +DIVERGE_AFTER=3000 \
                                +DIVERGE_PC=$(call top_symbol,red_store_pairs,second_store)
include dv/race.mk
