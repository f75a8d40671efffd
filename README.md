# Boyle-SMT

Boyle-SMT is a two-thread out-of-order RV64IMA_Zicsr_Zifencei execution core
with M and U modes for automotive safety processors. It renames three
instructions per cycle into 128 physical registers and tracks them in a
96-entry reorder buffer. Its threads run as two harts (split mode) or as a
redundant pair whose results a commit comparator checks before they retire,
and software switches between the two through an APB register without a
reset.

The figures below were measured on this tree, and the known issues at the
end list every target that it misses.

```
            +-------------------------- bsm_core ---------------------------+
 fetch  <-->| bsm_fetch                                                      |
 port       |  predictor --> target queues --> request register (_f1.._f3)  |
 (ids)      |  BTB, gshare,  32 blocks each    slots, 32-entry fetch queues  |
            |  return stacks                                                 |
            |    v                                                           |
            | bsm_thread_select/bsm_decode (_de) --> bsm_rename (_rn1, _rn2) |
            |                                        maps, free lists        |
            |                                                 v (_ds)        |
            |        +---------------+----------------+----------------+     |
            |        | bsm_rob       | bsm_issue_queue A, B, M          |     |
            |        | (96 entries,  +----------------+----------------+     |
            |        |  comparator)  | bsm_regfile + bsm_bypass (_rf)   |     |
            |        |               +------+--------+--------+--------+     |
            |        |               | ALU0 | ALU1   | muldiv | bsm_lsu|<--> data
            |        |<-- complete --+------+--------+--------+ release|     port
            |        +--> retire --> rename, LSU, CSR, fetch    gate   |     |
            | bsm_csr (M/U per thread)   bsm_redundancy: flush, replay,  <-->| APB,
            |                            mode switch, bsm_apb_regs       |   | faults
            +----------------------------------------------------------------+
```

## Features

Each feature is listed with the top-level runs of `make test-top` that
exercise it (`dv/README.rst` describes every run).

| Feature | Top-level runs |
| --- | --- |
| Split mode with two harts, each with its own M and U modes, CSRs and interrupts | `smt_sort_crc`, `smt_matmul_listwalk`, `random_1` to `random_12`, `shared_mp`, `shared_corr`, `shared_lrsc`, `interrupts_hart1` |
| Split mode with thread 1 parked, thread 0 taking every resource | `parked_sort`, `parked_crc`, `parked_matmul`, `parked_listwalk`, `rob_cap_parked` |
| Redundant mode: both threads run one program as two copies with their own mappings and physical registers | `red_sort`, `red_crc`, `red_matmul`, `red_listwalk`, `red_random_1` to `red_random_4`, `red_order`, `privilege_red`, `lrsc_refetch_red` |
| Commit comparator: up to three pairs retire per cycle only when both copies agree on PC, next PC, destination and value, exception and, for stores, address, size and data. A divergence flushes both threads and replays from the last agreed state, and the second failed replay of one instruction stops the core with a latched, dual-rail fatal output | `diverge_alu0`, `diverge_alu1`, `diverge_mul`, `diverge_div`, `diverge_lsu`, `diverge_branch`, `diverge_persistent`, `diverge_sweep_1` to `diverge_sweep_8`, `mispredict_diverge_t0`, `mispredict_diverge_t1`, `diverge_switch_fatal`, `diverge_parked_fatal`, `diverge_irq_0` to `diverge_irq_3`, `patch_pairops`, the eight `patch_<site>_t<n>` runs, `patch_fence`, `patch_fence_i`, `patch_csr_write`, `patch_ecall`, `patch_amo_persistent`, `patch_fence_persistent`, `addr_device_load_t0`, `addr_device_load_t1`, `addr_device_store_t0`, `addr_device_store_t1`, `addr_device_load_persistent`, `patch_block_offset_<seed>` and `patch_block_data_<seed>` (four seeds each), and the sixteen `patch_<site>_<change>_t<n>` runs of `race_pairops` with the watchdog off |
| Store comparison from registers: the views of each thread's two oldest unretired stores are compared in `_cm1`, and an outcome is used only for the store it names | `red_store_pairs`, `diverge_store_pairs` |
| Store release gate: in redundant mode only thread 0's copy of a store leaves, after agreement, and it is compared again with thread 1's retained copy at release. AMOs, LR, SC, CSR accesses and device accesses are pair operations, compared and performed once | `diverge_store_release`, `diverge_pair_amo`, `diverge_pair_lrsc`, `diverge_pair_device`, `red_order`, `patch_amo_or` |
| Mode switches without reset: split to redundant (thread 0's registers and CSRs are copied to thread 1), redundant to split (thread 1 restarts at a programmed vector), parking and starting thread 1, with no interrupt lost, no store sent twice and no AMO, SC or device access (or LR of a redundant pair) sent while a switch stops | `switch_roundtrip`, `switch_wfi`, `switch_traffic`, `switch_back_to_back`, `switch_refused`, `switch_irq_drain`, `switch_irq_redundant`, `switch_irq_pending`, `switch_irq_pending_split`, `switch_tb_refused`, `switch_reset_sort`, `switch_parked_redundant`, `switch_fetch_miss`, `switch_traffic_fetch_miss`, `diverge_switch`, `diverge_switch_parked`, `diverge_switch_escape`, `diverge_drain`, `diverge_drain_persistent`, `diverge_mode_after_0` to `diverge_mode_after_11`, `switch_access_<kind>_<step>` (`device`, `amo`, `lrsc` and `mixed`, steps 0 to 3), `switch_access_irq_redundant`, `switch_access_irq_split`, `switch_access_irq_parked` |
| Decoupled front end: a predictor (512-entry BTB, gshare with a 12-bit history per thread trained from the latest counter value, 8-entry return stacks) runs ahead into a 32-block target queue per thread. A request stage picks by ICOUNT and drives the fetch port from a register, with up to four sequential requests outstanding per thread besides its restart identifiers, responses in any order delivered in request order, and a 32-instruction fetch queue per thread | `imiss_sort_crc`, `imiss_matmul_listwalk`, `imiss_red_sort`, `imiss_red_random`, `recover_fetch_full`, `recover_fetch_full_red`, `recover_flush_miss`, `recover_flush_miss_red`, `flush_branches`, the `fetch_align_*` runs of the `branch`, `call`, `jal`, `stream` and `error` programs in both modes, the window runs of `make throughput` |
| Three-wide decode, rename and retirement, precise exceptions and interrupts | `isa`, `exceptions`, `interrupts`, `csr`, `privilege`, `wide`, `irq_amo`, `lrsc_refetch`, `irq_refetch`, `irq_refetch_red` and the twelve single-kind `irq_refetch_*` runs, `irq_device`, `irq_device_red`, `irq_device_store`, `irq_device_store_red`, `irq_device_amo`, `irq_device_amo_red`, `irq_device_sc`, `irq_device_sc_red`, `irq_latency_div_1` to `irq_latency_div_8`, `irq_latency_div_red_1` to `irq_latency_div_red_8`, `irq_device_run`, `irq_device_run_store` and `irq_device_run_steer` in both modes on seeds 2, 6 and 16 |
| Duplicated rename map tables with SECDED on every entry and copy comparison, free lists with parity and allocated bits, six checkpoints per thread, and a rebuild engine that recovers both threads. A thread retires nothing behind an erroneous lookup until the recovery flush | `upset_map_both`, `upset_map_both_red`, `upset_map_both_double`, `upset_hold_system`, `upset_map_fatal`, `upset_map_fatal_red`, `recover_restart_ids`, `recover_restart_busy`, and the campaigns of `make upsets` |
| Three 16-entry issue queues with single-cycle wakeup and select and a speculative load wakeup, 128 x 64-bit register file with eight read and four write ports, two ALUs, a four-stage multiplier and a radix-2 divider | `sort`, `crc`, `matmul`, `listwalk`, `random_1` to `random_12`, `sort_stall` |
| Load/store unit with a 24-entry load queue, a 16-entry store queue, store-to-load forwarding, ordering-violation replay, LR/SC and AMOs on the data port, and a device region whose accesses are sent once | `atomics`, `store_amo`, `store_amo_stall`, `device`, `store_error`, `shared_mp`, `shared_lrsc` |
| Recovery at a performed access: the access is kept with a SECDED copy and retires from it after the recovery, and a response outstanding at a fatal stop changes nothing | `recover_access`, `recover_access_red`, `recover_access_held`, `recover_access_held_red`, the ten `recover_kept_*` runs of both modes, `recover_kept_pair_upset`, `recover_kept_chain`, `recover_kept_chain_red`, `recover_trap_restart`, `recover_trap_restart_red`, `upset_kept_amo`, `upset_kept_amo_red`, `upset_kept_copy`, `upset_kept_copy_red`, `upset_kept_copy_fatal`, `upset_kept_copy_fatal_red` |
| A flush broadcast that leaves from a register, one channel per thread | `flush_branches`, `flush_trap`, `flush_cross_amo`, `flush_rob_cap` |
| Reset of every control flop, and runs from a random start state | `reset_sort`, `reset_random`, `initstate_isa`, `initstate_sort` |
| Fault event output and an APB register block for mode, status, error syndromes and counters, with a C header in `sw/bsm_regs.h` | `apb_isa`, `switch_refused`, `upset_map_fatal`, `upset_kept_copy_fatal`, and every other run, which fails on a fault event that it does not allow |
| Retirement watchdog | `switch_irq_redundant` (no recovery in a `wfi` longer than its limit). Its recovery is checked in the redundancy unit testbench, not by a top-level run |

## Documents

| Document | Content |
| --- | --- |
| `doc/specification.rst` | Behaviour of the core, redundant mode, error handling, mode switches, protocol models |
| `doc/interface.rst` | Ports, protocols and APB registers |
| `doc/units.rst` | Interfaces and timing between the units |
| `doc/design_review.rst` | Review findings and their fixes and tests |
| `dv/README.rst` | The testbench and how to run it |
| `dv/formal/README.rst` | The formal proofs, their assumptions and results |
| `dv/mutants/README.rst` | The deliberate test bugs and their results |
| `syn/README.rst` | Layout unit by unit, constraints, sign-off checks and the netlist simulation |
| `tools/README.rst` | Tool versions and which tool runs each step |

## Building and testing

The test command is `make ci`, which runs the suites of `make lint`,
`make elab`, `make test`, `make coverage` and `make formal` side by side from
one pool with a job for each core (`dv/README.rst`, Continuous integration).
`.ci/run` installs the cross assembler, the device-tree compiler and Spike,
and runs it. The tool commands are defined in `tools/tools.mk`, and
`tools/README.rst` says which tool runs each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bsm_core.f`, in the default build and in the build with the RAM macros (`BSM_ASAP7_MACROS`, with the port stubs of `syn/bsm_asap7_macros.sv`), and the stubs' pins against the macros' LEF and Liberty files, waivers in `rtl/bsm_lint.vlt` |
| `make elab` | Checks the elaborated core for latches, loops and driver faults, in both builds |
| `make test` | Unit testbenches, the reference model against Spike, the top-level programs, the split-mode throughput report, a small upset sample and the mutants |
| `make test-top` | Every top-level program, split and redundant (`dv/README.rst`) |
| `make test-fetch-port` | The top-level runs that load the fetch port |
| `make coverage` | Line, branch and cover-point coverage of the top-level runs and unit testbenches under Verilator, exclusions in `dv/coverage/exclusions.tsv` |
| `make formal` | The SymbiYosys proofs at the proof sizes, known failing proofs in `dv/formal/known_issues.tsv` (`dv/formal/README.rst`) |
| `make formal-unbounded` | The unbounded attempts at the ownership and store release proofs (outside CI) |
| `make throughput` | Split-mode IPC of the six kernel pairs over a window, `make throughput-loss` for the cycle accounting of each thread |
| `make ipc` | Single-thread IPC of each kernel, thread 1 idle |
| `make red-ipc` | Redundant-mode IPC of each kernel against thread 1 parked |
| `make upsets` | The full upset campaign, `UPSET_MODE=redundant` for redundant mode |
| `make synth` | Synthesis and timing of the full-size core at the slow corner, with cells and registers per unit, the worst slack before repair and that of the layout estimate (`syn/README.rst`) |
| `make pnr` | Synthesis, layout and equivalence check of each unit (`PNR_UNITS`), the netlist simulation and the sign-off table (`syn/README.rst`) |
| `make gate-sim` | `isa` on the synthesized core from unknown flops, against the reference model |
| `make model` | The two protocol models and the faulted copies of the retire model (outside CI) |

Spike is taken from the Python package `spike` (version 0.0.5.dev20), which
carries a Spike binary. The device-tree compiler it needs and the cross
compiler are Debian packages.

The mutant table `dv/mutants/mutants.tsv` lists 35 deliberate test bugs.
Each is applied to a copy of the tree and run against its unit's test, which
must fail. The product never contains them.

## Measured results

Each figure was measured with the make target named beside it, on the
full-size build. The rows that `.ci/run` measures come from its run on
commit `e037a54`. The later commits change documents only, but for one
change of the load/store unit testbench that gathers repeated lines into a
task, after which that testbench passed again on seeds 1 to 4 and in the
coverage build with the same 52 checks. The upset
campaigns and the window runs of `make ipc` and `make red-ipc` ran on commit
`f74bfb6`, and the synthesis and the netlist simulation on commit `4bac2d5`,
whose RTL, constraints and scripts equal this tree's. The layouts ran on
commits whose files that each unit reads equal this tree's (`syn/README.rst`
names them). The protocol models were run on release 1.0 and not again,
because nothing that they model changed. The constraints, port delays and
clock in `syn/` are those of release 1.0. The layout has one hook more, which
moves a macro whose pins lie on the M5 tracks and moves none in these
layouts (`syn/README.rst`).

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lint and elaboration check, default and macro builds | no finding | none | `make lint`, `make elab` |
| Unit testbenches | all pass | 12 of 12 pass in `.ci/run` (19 runs), the reorder buffer's on eight seeds (1, 2, 3, 10, 12, 16, 22 and 25) and the others on seed 1 | `make test` (unit-tests) |
| Reference model against Spike, one commit stream per program and hart | all match | 47 of 47 streams match: hart 0 of the model's 3 programs, 8 directed programs and the 4 kernels, and both harts of 2 directed programs, the 2 kernel pairs and the 12 random programs. `privilege` and `store_error` are left out (see Known issues) | `make test` (spike-check) |
| Top-level programs, split and redundant | all pass | 306 of 306 pass in `.ci/run` | `make test-top` |
| Split-mode throughput over a 100,000-cycle window, each of the six kernel pairs | at least 1.5 IPC | sort+crc 1.629, sort+matmul 1.509, sort+listwalk 1.397 (missed), crc+matmul 1.775, crc+listwalk 1.624, matmul+listwalk 1.540 | `make throughput` |
| Single-thread IPC over a window, thread 1 idle: sort, crc, matmul, listwalk | none | 0.821, 1.105, 0.958, 0.689 | `make ipc` |
| Redundant-mode IPC against thread 1 parked: sort, crc, matmul, listwalk | at least 65% | 0.634 against 0.806 (78.7%), 0.871 against 1.235 (70.5%), 0.781 against 1.201 (65.0%), 0.569 against 0.663 (85.8%) | `make red-ipc` |
| Random single-bit upsets in maps, free lists, ROB and issue queues ending with matching state | at least 99% of 2,000 in each mode | Split mode: 2,020 of 2,020 (100.00%), 1,400 detected, 599 masked, 21 latent, none failed. Redundant mode: 2,020 of 2,020 (100.00%), 1,377 detected, 642 masked, 1 latent, none failed. Each count includes the 20 upsets of its bound run, and no upset is on either miss list | `make upsets`, `make upsets UPSET_MODE=redundant` |
| Detection to restart fetch request of every thread, every fetch missing | at most 24 cycles | 3 cycles from the error report at the redundancy controller to the first thread's request, which is one cycle after the `RECOVERY` or `REPLAY` pulse, in both modes, and 7 to the later thread's in split mode and 4 in redundant mode, over 1,180 recoveries in split mode and 1,240 in redundant mode, 20 of each with every fetch missing. The report comes one cycle after the detection, or two for an error that rename finds, so the first request comes at most 5 cycles after the detection | `make upsets` |
| Worst setup slack of the synthesis estimate of the layout at 2353 ps, slow corner | 0 ps or better | -18.1 ps (missed), on the fetch queue's head. The run's closing note, which counts long wires in full, gives -188 ps from the mode-switch sequencer through retirement to the flush broadcast register (see Known issues) | `make synth` |
| Worst setup slack at 2353 ps, slow corner, before layout (ideal clocks, wires from fan-out, no repair) | information | -1,501.7 ps, 14,374 failing endpoints | `make synth` |
| Cells and registers (per unit in `build/synth/units.rpt`) | none | 788,336 and 127,393 | `make synth` |
| Units laid out with every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, and the routed netlist proved equal to the RTL | 13 of 13 | 13 of 13, each with no listed safety register joined or dropped. The least setup slack at WC is 43.9 ps (load/store unit) and the least hold slack at BC 16.6 ps (fetch unit), table in `syn/README.rst` | `make pnr` (`make pnr-units`) |
| Synthesized core running `isa` from unknown flops against the reference model, every control output known after reset | pass | pass: `isa` runs 2,289 cycles and matches the model (361 doublewords of memory), no control output unknown from the second reset cycle on | `make gate-sim` |
| Mutants killed or proved equivalent | all but at most two waived | 33 of 35: 30 killed and M03, M12 and M14 proved equivalent, M32 and M40 waived | `make test` (mutants) |
| Line and branch coverage of `rtl/` under Verilator, exclusions with reasons | at least 90% each | 99.5% of lines (3,746 of 3,764) and 98.1% of branches (1,377 of 1,403), 32 exclusions with reasons, in `.ci/run`, where all 69 top-level coverage runs and the 12 unit testbenches pass. 30 of the 33 cover points of the checkers are hit (see Known issues) | `make coverage` |
| Corner cover points of the test plan | all hit | 18 of 18 | `make coverage` |
| Formal proofs on the proof-size build: retirement order and replay flush (unbounded), register ownership (7 steps), and store release split by kind of write, plain stores (10 cycles), device stores and AMOs (9 cycles) and SCs (12 cycles) | all pass | 6 of 6, in `.ci/run` | `make formal` |
| Formal proof of the replay restart bound with the fetch memory's longest answer | pass | pass, unbounded: every restart request valid within 6 cycles of the recovery broadcast, or 9 once the trap flush of another thread's kept access has met it (9 and 12 of the 24 from detection with `replay_flush`) | `make formal` |
| Protocol models, and the faulted copies of the retire model | no error in the models, an error in each copy | as targeted: `release_protocol` (13,106 states) and `retire_pipeline` (43,343 states) end with no error, and the faulted copies report a marked load retired and a compare group not at the head, each within 5 seconds | `make model` |
| `.ci/run` wall time | under 30 minutes on 8 cores | 23.8 minutes on eight cores, every suite passing (504 passed, 0 failed), with 143.4 minutes of processor time. It was not held to two cores on this tree. The processor time of every suite is in `dv/README.rst` (CI time) | `.ci/run` |

The throughput figure counts the cycles of a window in which both kernels
loop on fresh input (`dv/README.rst`, Throughput measurement). The states,
rules and run times of the protocol models are given in the specification
(Protocol models).

## Known issues

- `make race-sweep`, which runs outside CI and was not run again after the
  access stop, failed nine of its runs on the
  testbench's own check that a patched fetch answer is followed by a replay
  within 300 cycles (for example `race_store_addi_t0_p0_s2` and
  `race_ecall_after_t0_p0_s2`). In these runs the patched block is fetched
  well ahead of its use, and the one replay comes about 400 cycles after the
  answer. Each run otherwise ends with one replay and matching state. The
  check, not the core, needs the change.
- Split-mode throughput of sort with listwalk (1.397 IPC) misses the target
  of 1.5 (`make throughput`). Two attempts were made on the decoupled front
  end: the front end itself, which left this pair at 1.371, and predictor
  training from the latest counter value, which brought sort with matmul
  (1.509) and matmul with listwalk (1.540) above the target but left this
  pair where it was. The cycle accounting (`make throughput-loss`, table in
  `dv/README.rst`, Throughput measurement) puts its losses on listwalk's
  load-queue and register shares behind its chain of dependent loads, on
  sort's data-dependent merge branch and on empty fetch queues behind fetch
  misses. The BTB set takes the parity of the tag bits in its top bit, so the
  harts' code, which lies 4 MB apart, uses different halves of the sets. A
  pair's figure moves by about 0.02 with the fetch model's random draws.
  Single-thread listwalk runs at 0.689 IPC (`make ipc`), because the load
  confirm and the wakeup of a missing load each leave a flop one cycle later,
  which lengthens a pointer chase, and every data request leaves the port
  register, so the load-to-use latency of a hit is five cycles.
- Redundant-mode matmul runs at 65.0% of its parked IPC (`make red-ipc`,
  0.781 against 1.201), on the target with no margin. The training change
  raised parked matmul from 1.064 to 1.201 and redundant matmul only from
  0.738 to 0.781. Why redundant mode gains less was not measured.
- The synthesis estimate of the layout of the whole core misses 425 MHz by
  18.1 ps (`make synth`) on the fetch queue's head. The head's loop runs
  through thread select and decode and back to the queue as the pop, and
  synthesis splits its cycle between the queue, which it builds once for
  both threads, and the queue's readers. Timed with wires from fan-out alone,
  the paths from the head into thread select and decode have more than
  600 ps to spare, so the miss comes from the wires between the fetch unit
  and its readers. Five attempts have been made at this loop, and the three
  that this tree keeps are the split queue with the target queue's own index
  registers, the head register without a load enable, and thread select's
  room worked out for every count of the chosen group. The closing note of
  the same synthesis run, which counts the wires of the estimate in full,
  misses the clock by 188 ps on a path from the mode-switch sequencer's state
  through the reorder buffer's retirement choice to the flush broadcast
  register. The report of the estimate does not hold that path. `make synth`
  prints both figures. Every unit layout meets the clock at both corners, so
  only the timing of the whole core shows these paths, and a path between
  two units is timed in full only there. The tables are in `syn/README.rst`
  (Synthesis of the whole core). Before repair the core misses by 1,501.7 ps
  (`make synth`, 14,374 failing endpoints), a figure that times ideal clocks
  and wires from fan-out.
- An LR to the device region in split mode leaves the data port from the
  address stage without being marked performed, so an interrupt or a flush
  before it retires can send it again. The interface expects the device to
  answer such an access with an error. The mode switch's access stop holds it
  like the other device accesses.
- The switch access monitor and the interrupt monitor stop checking a switch
  once a recovery is reported during it, so a stop that holds accesses again
  after a recovery wait is not checked. For a switch between split mode and
  split mode with thread 1 parked the monitors take the switch's end from
  the first fetch request after the stop or from a `STATUS` read, up to
  about 9 cycles late, and an interrupt taken in the cycle of the resume's
  fetch request passes with no margin (`switch_access_irq_parked`).
- A fatal error reported while a mode switch holds an access is covered by
  reasoning only (review row SW-4). No test aims at it.
- The fetch unit testbench fails one phase at seeds 37, 130 and 142, which
  `make test` does not run (it runs seed 1). At seed 37 the third hit behind
  a miss in phase "miss with three hits behind" is not seen reaching the
  queue in its round, at 130 phase "redundant training" reports an error and
  at 142 phase "same offsets". The same seeds fail on the fetch unit before
  the fetch lanes, so the change did not bring them, and whether the
  testbench or the unit is at fault was not looked into.
- A guessed request is killed by its identifier. The front end keeps no
  epoch counter, because a killed identifier is not reused until its answer
  has come back.
- The predictor reads a thread in the cycle of that thread's flush broadcast,
  and the kill drops that read. A BTB update that could have been written in
  that cycle then takes the next predictor cycle, which the redirect block
  needs, and its delivery is one cycle later (fetch unit testbench, seed 7).
  The specification states this delay. A change that leaves the flushed
  thread out of that read was tried and not merged.
- The predictor's training checker asserts that a training whose counter was
  sent in the last 16 trainings moves one step from the value sent. A start
  one step off in the direction of the training can pass that check at a
  saturated counter. A training that a full update queue drops stays in the
  recent-counter table one step ahead of the counter table, which no run has
  shown.
- The fetch queue keeps the 29 entries behind its head in flops rather than
  behind a RAM wrapper, because it needs three reads and four writes per
  cycle, and so does the target queue's entry array. The target queue keeps
  its own copies of the training and flush indices, which no assertion
  compares with the fetch unit's.
- `irq_refetch` and `irq_refetch_sc` each meet an SC waiting at the head in
  only one of their 32 rounds (`make test-top`), because the SC waits there
  for only a few cycles and the timer steps by 4. A change of the fetch or
  data timing can lose that round again, and `+IRQ_AT_HEAD` then fails the
  run.
- The `replay_restart` proof assumes that no branch resolves while a
  recovery's restart waits, and that the only flush in that time is the
  thread flush of a kept access's trap, at most one per thread, which
  replaces that thread's restart. The restart checker asserts both in every
  top-level run, and `recover_trap_restart` meets such a trap in 12 of its 32
  recoveries. Once such a trap has met the other thread's waiting restart,
  that restart may come 9 cycles after the broadcast (12 after detection).
  The `replay_flush` proof keeps fetch running for the first 12 cycles after
  the broadcast, which covers them.
- The replay bound of 24 cycles assumes that the fetch memory accepts the
  restart request. The interface gives the longest answer time (46 cycles)
  but no limit on how long `ifetch_req_ready_i` may stay low.
- The register ownership proof is bounded to 7 steps on the proof-size build
  (`BSM_TINY`), and it does not cover mode switches or the parked
  configuration. The unbounded attempt (`make formal-unbounded`, `abc pdr`
  with the strengthening invariants) was stopped at 40 minutes of processor
  time undecided, having proved that each free list holds its thread's share
  and four of the helper invariants, but not that no register is lost or
  held twice. The store release properties are checked by three bounded
  proofs on the proof-size build, each to the first cycle in which its kind
  of write can leave plus one: plain stores to 10 cycles, device stores and
  AMOs to 9 cycles and SCs to 12 cycles. The unbounded attempt at the
  plain-store part was stopped at 40 minutes undecided, having proved only
  that every write carries hart 0, so later releases are checked by the
  concurrent twin in every top-level run. The harness dispatches and retires
  one micro-op per group, keeps addresses below 64, data below 256 and PCs
  below 256, and assumes rules of the issue queue, reorder buffer and thread
  select that no proof covers. The store release checker asserts them in
  every top-level run (`dv/formal/README.rst`, Store release).
- The retirement order proof runs the small build, whose reorder buffer has
  one bank, so the three-bank read of the full-size build is checked only by
  simulation and the `a_head_bank` assertion.
- The comparator pairs store view `v` of thread 0 with view `v` of thread 1,
  which holds only while both store queues have committed the same number of
  stores. Both copies commit a store pair in the same cycle, so the counts
  stay equal, and no test makes them differ. If they did, no outcome would
  name the store pair, the pair would wait, and the retirement watchdog, not
  the comparator, would start the recovery.
- A store pair retires on the comparison of the views of the cycle before
  `_cm2`. A queue entry whose address or data changed after that cycle would
  retire on the older comparison. The queue writes them once, two cycles
  before the store completes, and the store release checker compares both
  copies' views again in the cycle of retirement in every top-level run.
- Mutant M45 (an outcome used for a store it does not name) is killed only by
  the reorder-buffer checker's `a_store_outcome_once`. The reorder-buffer
  testbench's scoreboard has no case with a differing store pair in view 0
  beside an agreeing pair in view 1, with which the mutant would retire the
  differing pair.
- The specification does not give the cycle in which the kept copy of a
  performed access is checked. A single flipped bit is reported by a
  corrected event one cycle after the access retires, and two flipped bits
  stop the core three cycles after the flip, before the response arrives.
  The syndrome bits 15:0 of a kept-copy report and, in redundant mode, its
  thread bit are not specified, so `upset_kept_copy` and
  `upset_kept_copy_fatal` do not check them.
- After a fatal stop the load/store unit's `performed_pending` stays set once
  the last response arrives, because only a retirement or a flush clears it.
  Nothing outside the core sees it. A store error response after the stop
  does not update `STORE_ERR`, as the specification's rule for responses
  after a fatal stop requires. The load/store unit testbench never raises
  the fatal stop input, which only the top-level runs drive.
- Rename's error reports reach the controller two cycles after the
  detection. The retirement hold then starts in the same cycle in which the
  first younger micro-op could retire, with no cycle to spare.
  `bsm_rename_hold_checker` (`a_younger_uop_held`) follows every entry that
  the thread dispatches behind an erroneous lookup, stores, branches and
  system instructions included, in every top-level run. It is not compiled
  into the unit testbenches, because none has both rename and the reorder
  buffer. `upset_hold_system` places system instructions behind erroneous
  lookups. A planted fault that lets held system instructions through
  thread select passes it, because the recovery flush removes them before
  any retires, and the checker fires only when the controller's rename
  reports are dropped as well (`dv/README.rst`, Rename error hold).
- A lookup that corrects a single flipped bit writes the corrected code back
  to both map copies, but not to the checkpoints. A branch kill that
  restores a checkpoint taken before the write-back brings the flipped bit
  back, so it can be corrected and reported again, or combine with a later
  upset of the same entry into an uncorrectable one, which costs a recovery
  instead of a correction (`upset_map_both_red` under Verilator). The
  specification allows it. The upset injector likewise takes an upset as
  closed once it is corrected, without looking at the checkpoints.
- The upset injector's summary line prints the worst cycles from detection
  to recovery flush as 18446744073709551615 in a run where the flush came in
  the cycle in which a performed access moved the start of the bound
  (`make upsets`, `run_8`). The figure is printed only, and no check reads
  it.
- Three checker cover points are never hit in `make coverage`, because the
  runs built to reach them are not coverage runs, and the simulator reports
  no cover hits of its own: line 240 of
  `bsm_replay_restart_checker.sv`, a trap flush meeting a waiting restart
  (`recover_trap_restart`), and lines 406 and 432 of `bsm_rob_checker.sv`, a
  head pair that differs in its word while one copy is incomplete (the
  `patch_*` runs) and one that waits alone as a pair operation (the
  `addr_device_*` runs).
- The core keeps `menvcfg.FIOM` writable and makes `hpmcounter3` to `31`
  illegal in U mode, where Spike keeps FIOM at 0 and lets `mcounteren`
  enable those counters. The architecture leaves both open, so `privilege`,
  which tests them, is left out of the Spike check, and so is `store_error`,
  whose error response Spike does not model (`dv/README.rst`, Reference
  model against Spike).
- A store already on the data port can still be accepted in the cycle in
  which a fatal stop is decided. AMOs, SC, LR and device accesses wait one
  cycle in the port register, and redundant-mode store releases go every
  second cycle.
- APB read data follows the address of the access phase, as APB provides.
  Every other output leaves a flop, the fetch request outputs included.
- CSR instructions complete one cycle after execute, which costs about 5% of
  the cycles of the `csr` program.
- The reorder buffer's write cycle still folds two parities of the entry
  (the next PC's and the payload's), which rename 2 could form a stage
  earlier.
- Mutants M32 and M40 are waived (`dv/mutants/waivers.tsv` gives the
  reasons), the two waivers allowed. M40 (`rtl/bsm_rob_array.sv`) adds a
  loop pass with `b` equal to `ROB_BANKS`, and no entry index modulo
  `ROB_BANKS` equals that value, so it is equivalent by reasoning. An
  equivalence proof of the array did not finish in 500 seconds. M32 has no
  equivalence proof.
- The BTB update queue keeps every update in every run (checker assertion
  `a_btb_kept`), which is not proved. A long burst of more than one net push
  per cycle could still fill its 8 entries.
- The split of the load/store unit and of rename has no finished equivalence
  proof. The unit test logs and the cycle counts of every top-level run were
  the same as before the split.
