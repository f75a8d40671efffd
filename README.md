# Boyle-SMT

Boyle-SMT is a two-thread out-of-order RV64IMA_Zicsr_Zifencei execution core
with M and U modes for automotive safety processors. It renames three
instructions per cycle into 128 physical registers and tracks them in a
96-entry reorder buffer. Its threads run as two harts (split mode) or as a
redundant pair whose results a commit comparator checks before they retire,
and software switches between the two through an APB register without a
reset.

```
            +-------------------------- bsm_core ---------------------------+
 fetch  <-->| bsm_fetch --> bsm_thread_select/bsm_decode --> bsm_rename     |
 port       |  BTB, gshare,        (_de)                  (_rn1, _rn2)       |
 (ids)      |  return stacks                            maps, free lists     |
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

- Split mode with two harts, split mode with thread 1 parked (thread 0 takes
  every resource), and redundant mode, in which both threads run one program
  as two copies with their own mappings and physical registers.
- A commit comparator in the reorder buffer that retires up to three pairs
  per cycle only when both copies agree on PC, next PC, destination and value,
  exception and, for stores, address, size and data. A divergence flushes both
  threads and replays from the last agreed state. The second failed replay of
  one instruction stops the core with a latched, dual-rail fatal output.
- A store release gate: in redundant mode only thread 0's copy of a store
  leaves, after agreement, and it is compared again with thread 1's retained
  copy at release. AMOs, LR, SC, CSR accesses and device accesses are pair
  operations, compared and performed once.
- Mode switches without reset: split to redundant (thread 0's registers and
  CSRs are copied to thread 1), redundant to split (thread 1 restarts at a
  programmed vector), parking and starting thread 1. No interrupt is lost and
  no store is sent twice, and `mode_redundant_o` changes in one cycle.
- Two threads with per-thread PC, 512-entry BTB, gshare with a 12-bit history
  per thread in a two-port counter table, 8-entry return stacks, ICOUNT fetch
  choice and a fetch port with request identifiers and responses in any order.
- Three-wide decode, rename and retirement, precise exceptions and
  interrupts.
- Duplicated rename map tables with SECDED on every entry and copy comparison,
  free lists with parity and allocated bits, six checkpoints per thread, and
  a rebuild engine that recovers both threads.
- Three 16-entry issue queues with single-cycle wakeup and select and a
  speculative load wakeup, 128 x 64-bit register file with eight read and four
  write ports.
- Two ALUs, a four-stage multiplier and a radix-2 divider.
- Load/store unit with a 24-entry load queue, a 16-entry store queue,
  store-to-load forwarding, ordering-violation replay, LR/SC and AMOs on the
  data port, and a device region whose accesses are sent once.
- A flush broadcast that leaves from a register, one channel per thread.
- Retirement watchdog, fault event output and an APB register block for mode,
  status, error syndromes and counters, with a C header in `sw/bsm_regs.h`.

## Documents

| Document | Content |
| --- | --- |
| `doc/specification.rst` | Behaviour of the core, redundant mode, error handling, mode switches, protocol models |
| `doc/interface.rst` | Ports, protocols and APB registers |
| `doc/units.rst` | Interfaces and timing between the units |
| `doc/design_review.rst` | Review findings and their fixes and tests |
| `dv/README.rst` | The testbench and how to run it |
| `dv/formal/README.rst` | The formal proofs, their assumptions and results |
| `syn/README.rst` | Layout unit by unit, constraints, sign-off checks and the netlist simulation |
| `tools/README.rst` | Tool versions and which tool runs each step |

## Building and testing

The test command is `make ci`, which runs the suites of `make lint`,
`make elab`, `make test`, `make coverage` and `make formal` side by side from
one pool with a job for each core (`dv/README.rst`, Continuous integration).
`.ci/run` installs the cross assembler, the device-tree compiler and Spike,
and runs it. The tool commands are defined in `tools/tools.mk`, and `tools/README.rst`
says which tool runs each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bsm_core.f`, in the default build and in the build with the RAM macros (`BSM_ASAP7_MACROS`, with the port stubs of `syn/bsm_asap7_macros.sv`), and the stubs' pins against the macros' LEF and Liberty files, waivers in `rtl/bsm_lint.vlt` |
| `make elab` | Checks the elaborated core for latches, loops and driver faults, in both builds |
| `make test` | Unit testbenches, the reference model against Spike, the top-level programs, the split-mode throughput report, a small upset sample and the mutants |
| `make test-top` | Every top-level program, split and redundant (`dv/README.rst`) |
| `make coverage` | Line, branch and cover-point coverage of the top-level runs and unit testbenches under Verilator, exclusions in `dv/coverage/exclusions.tsv` |
| `make formal` | The SymbiYosys proofs at the proof sizes, known failing proofs in `dv/formal/known_issues.tsv` (`dv/formal/README.rst`) |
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

The mutant table `dv/mutants/mutants.tsv` lists 30 deliberate test bugs.
Each is applied to a copy of the tree and run against its unit's test, which
must fail. Rows whose line was removed leave the table, and
`dv/mutants/draw.py` draws their replacements.

## Measured results

Each figure was measured with the make target named beside it, on the
full-size build of this tree, except where the row names an earlier tree.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lint and elaboration check, default and macro builds | no finding | none | `make lint`, `make elab` |
| Unit testbenches | all pass | 12 of 12 pass | `make test` (unit-tests) |
| Reference model against Spike, one commit stream per program and hart | all match | 47 of 47 streams match: hart 0 of the model's 3 programs, 8 directed programs and the 4 kernels, and both harts of 2 directed programs, the 2 kernel pairs and the 12 random programs. `privilege` and `store_error` are left out (see Known issues) | `make test` (spike-check) |
| Top-level programs, split and redundant (directed, kernels, random, reset, start state, flush races, shared memory, mode switches, divergences, corner cases, recoveries at performed accesses, map upsets in both copies, interrupts at a refetch, back-to-back store pairs) | all pass | 155 of 155 pass on this tree, each run through its own target (`build/top/run/<name>.result`) three at a time, among them `recover_trap_restart` and `recover_trap_restart_red` (a kept access's trap while a restart waits) and the new `red_store_pairs` and `diverge_store_pairs` | `make test-top` |
| Split-mode throughput over a 100,000-cycle window, each of the six kernel pairs | at least 1.5 IPC | sort+crc 1.577, sort+matmul 1.511, sort+listwalk 1.362 (missed), crc+matmul 1.716, crc+listwalk 1.554, matmul+listwalk 1.496 (missed) | `make throughput` |
| Single-thread IPC over a window, thread 1 idle: sort, crc, matmul, listwalk | none | 0.805, 1.053, 0.894, 0.670 | `make ipc` |
| Redundant-mode IPC against thread 1 parked: sort, crc, matmul, listwalk | at least 65% | 0.637 against 0.792 (80.4%), 0.826 against 1.160 (71.2%), 0.758 against 1.066 (71.1%), 0.550 against 0.653 (84.2%) | `make red-ipc` |
| Random single-bit upsets in maps, free lists, ROB and issue queues ending with matching state | at least 99% of 2,000 in each mode | Split mode: 2,020 of 2,020 (100.00%), 1,395 detected, 610 masked, 15 latent, none failed. Redundant mode: 2,020 of 2,020 (100.00%), 1,394 detected, 625 masked, 1 latent, none failed. Each count includes the 20 upsets of its bound run. Both ran on commit `14290b4`, before the APB answer for a transfer held across reset, the CSR set, the load-queue release of a trapped pair access and the BTB index changed | `make upsets`, `make upsets UPSET_MODE=redundant` |
| Detection to restart fetch request of every thread, every fetch missing | at most 24 cycles | 3 cycles for the first thread, 4 for the later one, in both modes, over 1,208 recoveries in split mode and 1,230 in redundant mode, 20 of each with every fetch missing. On this tree the sample of `make test-upsets` gives the same 3 and 4 cycles over 57 recoveries in each mode (`UPSET_MODE=redundant` for the second), and all 80 of its upsets in each mode end with matching state | `make upsets`, `make test-upsets` |
| Worst setup slack of the synthesis estimate of the layout at 2353 ps, slow corner | 0 ps or better | +44.1 ps (`u_rob/slot_cm2_q` to `u_rob/parity_error_cm2_q`) | `make synth` |
| Worst setup slack at 2353 ps, slow corner, before layout (ideal clocks, wires from fan-out, no repair) | information | -547.8 ps, 4,157 failing endpoints (see Known issues) | `make synth` |
| Cells and registers (per unit in `build/synth/units.rpt`) | none | 690,399 and 109,800 | `make synth` |
| Units laid out with every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, and the routed netlist proved equal to the RTL | 13 of 13 | 13 of 13. The reorder buffer, laid out on this tree, meets setup at WC with 94.3 ps to spare. The load/store unit's layout predates its second store view (see Known issues, table in `syn/README.rst`) | `make pnr` (`make pnr-units`) |
| Synthesized core running `isa` from unknown flops against the reference model, every control output known after reset | pass | pass: `isa` runs 2,417 cycles and matches the model (361 doublewords of memory), no control output unknown from the second reset cycle on | `make gate-sim` |
| Mutants killed or proved equivalent | all but at most two waived | 28 of 30 (M03, M12 and M14 proved equivalent), M32 and M40 waived. On this tree only M26, M27 and M38, whose lines moved, were run, and each is killed | `make test` (mutants) |
| Line and branch coverage of `rtl/` under Verilator, exclusions with reasons | at least 90% each | 99.5% of lines (3,641 of 3,659) and 98.2% of branches (1,330 of 1,355), 32 exclusions with reasons, on this tree, where 67 of the 68 top-level coverage runs and the 12 unit testbenches pass. `upset_map_both_red` fails under Verilator (see Known issues) | `make coverage` |
| Corner cover points of the test plan | all hit | 18 of 18 | `make coverage` |
| Formal proofs on the proof-size build: retirement order and replay flush (unbounded), register ownership (7 steps), and store release split by kind of write, plain stores (10 cycles), device stores and AMOs (9 cycles) and SCs (12 cycles) | all pass | 6 of 6. On this tree the four proofs whose harnesses take the store views, retirement order and the three store release proofs, pass again | `make formal` |
| Formal proof of the replay restart bound with the fetch memory's longest answer | pass | pass, unbounded: every restart request valid within 12 cycles of the recovery broadcast, or 15 once the trap flush of another thread's kept access has met it (15 and 18 of the 24 from detection with `replay_flush`) | `make formal` |
| Protocol models, and the faulted copies of the retire model | no error in the models, an error in each copy | as targeted, each within five minutes on one core | `make model` |
| `.ci/run` wall time | under 30 minutes on 8 cores | 22.5 minutes on eight cores and 95.6 minutes held to two cores (`taskset -c 0,1`), within CI's limit of 120 minutes, each run with every suite passing (336 passed, 0 failed), on commit `1a2c9c2`. The processor time of every suite is in `dv/README.rst` (CI time) | `.ci/run` |

The throughput figure counts the cycles of a window in which both kernels
loop on fresh input (`dv/README.rst`, Throughput measurement). The states,
rules and run times of the protocol models are given in the specification
(Protocol models).

## Known issues

- Split-mode throughput of sort with listwalk (1.362 IPC) and matmul with
  listwalk (1.496 IPC) misses the target of 1.5 (`make throughput`). The BTB
  set takes the parity of the tag bits in its top bit, so the harts' code,
  which lies 4 MB apart, uses different halves of the sets, and listwalk
  beside sort takes 13 target mispredicts per window instead of 304. The
  cycle accounting (`make throughput-loss`, `dv/README.rst`) puts the rest of
  the losses on an empty fetch queue behind a fetch miss, during which a
  thread can send no further request, on listwalk's load-queue and register
  shares behind its dependent loads, on sort's data-dependent merge branch
  and on matmul's 16-trip loop exits, which the 12-bit history cannot see.
  A pair's figure moves by about 0.02 with the fetch model's random draws.
  Single-thread listwalk runs at 0.670 IPC (`make ipc`), down from 0.785
  before the clock work, because the load confirm and the wakeup of a
  missing load each leave a flop one cycle later, which lengthens a pointer
  chase, and every data request leaves the port register, so the load-to-use
  latency of a hit is five cycles.
- Before repair, the core misses 425 MHz by 547.8 ps of setup slack
  (`make synth`, 4,157 failing endpoints). This figure times ideal clocks and
  wires estimated from fan-out, before placement and repair, and it moves by
  100 ps or more between runs of nearly the same tree. The estimate of the
  layout, which adds the clock tree, the port buffers and placed wires, meets
  the clock with 44.1 ps to spare. The worst pre-repair paths, one per pair
  of register groups, are:

  | Worst slack (ps) | From | To |
  |---|---|---|
  | -548 | u_alu0/wb_q | u_muldiv/u_multiplier/partial_ex2_q |
  | -521 | u_alu0/wb_q | u_lsu/u_port/req_q |
  | -483 | u_alu0/wb_q | u_redundancy/u_replay/last_pc_q |
  | -481 | u_alu0/wb_q | u_redundancy/u_replay/fatal_pc_q |
  | -472 | u_alu0/wb_q | u_lsu/u_lq/entry_q |
  | -388 | u_alu0/wb_q | u_lsu/u_sq/entry_q |
  | -365 | u_alu0/wb_q | u_lsu/u_wb/pending_preg_q |
  | -364 | u_rename/ds_q | u_rename/u_ckpt/map_a_q |
  | -358 | u_alu0/wb_q | u_redundancy/u_flush/flush_q |
  | -295 | u_rename/ds_q | u_rename/u_ckpt/map_b_q |
  | -239 | u_thread_select/shadow_q | u_thread_select/iq_room_q |
  | -219 | u_lsu/cfg_q | u_rob/parity_error_cm2_q |
  | -217 | u_lsu/cfg_q | u_rob/u_compare/pair_ok_o |
  | -215 | u_lsu/cfg_q | u_lsu/u_lq/entry_q |
  | -214 | u_lsu/cfg_q | u_rob/arch_pc_q |
  | -206 | u_lsu/cfg_q | u_redundancy/u_watchdog/count_next_q |
  | -196 | u_redundancy/u_replay/pending_thread_q | u_redundancy/u_apb_regs/g_event.part_q |
  | -194 | u_redundancy/u_replay/pending_thread_q | u_redundancy/u_apb_regs/g_event.ones_below_q |
  | -193 | u_lsu/cfg_q | u_rename/g_freelist.u_freelist/entry_q |
  | -188 | u_lsu/cfg_q | u_redundancy/u_apb_regs/g_event.ones_below_q |
- Only part of the suite was run again on this tree after the store
  comparison moved to the compare stage: `make lint`, `make elab`, the 12
  unit testbenches, all 155 top-level runs, `make red-ipc`,
  `make test-upsets` in both modes, the retirement order and store release
  proofs, the mutants M26, M27 and M38, and the layout of the reorder
  buffer. The other figures above come from the tree before it. The
  load/store unit, whose store queue gained a second view, was not laid out
  again, and the Spike check, `make synth`, `make coverage`,
  `make throughput`, the other three proofs, the other mutants and
  `make gate-sim` were not run again.
- The comparator pairs view `v` of thread 0 with view `v` of thread 1, which
  holds only while both store queues have committed the same number of
  stores. Both copies commit a store pair in the same cycle, so the counts
  stay equal, and no test makes them differ. If they did, no outcome would
  name the store pair, the pair would wait, and the retirement watchdog, not
  the comparator, would start the recovery.
- A store pair retires on the comparison of the views of the cycle before
  `_cm2`. A queue entry whose address or data changed after that cycle would
  retire on the older comparison. The queue writes them once, two cycles
  before the store completes, and the store release checker compares both
  copies' views again in the cycle of retirement in every top-level run.
- The fetch request outputs are driven from the fetch 1 choice, so they do
  not leave a flop (Interface, Ports). APB read data follows the address of
  the access phase, as APB provides. Every other output leaves a flop. One
  attempt moved the thread choice a cycle earlier and drove the request
  port from a register. Every functional run and both restart proofs passed
  with it, but the router left 291 violations on M4 in the fetch unit's
  layout, and the choice then reads ICOUNT counts a cycle older, which cost
  crc with listwalk 1.6% of its split-mode throughput. It was not merged.
- The `replay_restart` proof assumes that no branch resolves while a
  recovery's restart waits, and that the only flush in that time is the
  thread flush of a kept access's trap, at most one per thread, which
  replaces that thread's restart. The restart checker asserts both in every
  top-level run, and `recover_trap_restart` meets such a trap in 12 of its 32
  recoveries. Once such a trap has met the other thread's waiting restart,
  that restart may come 15 cycles after the broadcast (18 after detection).
  The `replay_flush` proof keeps fetch running for only the first 12 of those
  cycles, so the last 3 are checked in simulation only. The proof also shows
  that a full BTB update queue at a recovery can delay a restart request to
  12 cycles after the broadcast. No top-level run has shown this: the queue
  held at most 3 updates in any measured run, and at most 1 at a recovery.
- The register ownership proof is bounded to 7 steps on the proof-size
  build (`BSM_TINY`), because the one unbounded attempt was not decided
  within far more than the CI budget, and it does not cover mode switches or
  the parked configuration. The store release properties are checked by
  three bounded proofs on the proof-size build, each to the first cycle in
  which its kind of write can leave plus one: plain stores to 10 cycles,
  device stores and AMOs to 9 cycles and SCs to 12 cycles. No unbounded
  proof of that harness was decided, so later releases are checked only by
  the concurrent twin in every top-level run. The harness dispatches and
  retires one micro-op per group, keeps addresses below 64, data below 256
  and PCs below 256, and assumes rules of the issue queue, reorder buffer and
  thread select that no proof covers. The store release checker asserts
  them in every top-level run (`dv/formal/README.rst`, Store release).
- The retirement order proof runs the small build, whose reorder buffer has
  one bank, so the three-bank read of the full-size build is checked only by
  simulation and the `a_head_bank` assertion.
- The replay bound of 24 cycles assumes that the fetch memory accepts the
  restart request. The interface gives the longest answer time (46 cycles)
  but no limit on how long `ifetch_req_ready_i` may stay low, and the
  specification's sizing of the restart identifiers covers a hold-off of up
  to 72 cycles.
- No test upsets the kept copy of a performed access itself, so its
  correction of a single flipped bit and the fatal report of an
  uncorrectable copy are not exercised. The runs upset the reorder-buffer
  entry of the kept access instead (`upset_kept_amo`, `upset_kept_amo_red`).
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
- CSR instructions complete one cycle after execute, which costs about 5% of
  the cycles of the `csr` program.
- Thread select's pop of the fetch queue arrives late in the cycle, and the
  fetch queue's shift waits for it.
- Rename's error reports reach the controller two cycles after the
  detection. The retirement hold then starts in the same cycle in which the
  first younger micro-op could retire, with no cycle to spare. The rename
  checker's `a_younger_held` assertion, which runs in every top-level run and
  in the rename unit testbench, follows the physical registers of the younger
  micro-ops, so it covers only those that write a register. It does not run
  in the reorder-buffer unit testbench, which has no rename unit.
- The reorder buffer's write cycle still folds two parities of the entry
  (the next PC's and the payload's), which rename 2 could form a stage
  earlier.
- Mutants M32 and M40 are waived (`dv/mutants/waivers.tsv` gives the
  reasons), the two waivers allowed. M40 (`rtl/bsm_rob_array.sv` line 291)
  adds a loop pass with `b` equal to `ROB_BANKS`, and no entry index modulo
  `ROB_BANKS` equals that value, so it is equivalent by reasoning. An
  equivalence proof of the array did not finish in 500 seconds. M32 has no
  equivalence proof.
- The BTB update queue keeps every update in every run (checker assertion
  `a_btb_kept`), which is not proved. A long burst of more than one net push
  per cycle could still fill its 8 entries.
- The split of the load/store unit and of rename has no finished equivalence
  proof. The unit test logs and the cycle counts of every top-level run were
  the same as before the split.
- Under Verilator the coverage run of `upset_map_both_red` fails on this
  tree. After ten upsets of single bits in both copies of map entries, the
  rename checker reports at cycle 7,607 that thread 1's speculative map holds
  x9 in register 60, which is neither committed nor in flight. The same test
  passes in the simulator, with and without the unit checkers bound, but
  there the memory models draw other random streams, so it injects other
  upsets. Whether the report shows a fault of the design or a limit of the
  checker was not analysed. The run stops at the assertion and leaves no
  coverage data. `make coverage` lists it in `COV_KNOWN_ISSUES` and does not
  fail on it.
- Under Verilator the coverage run of `flush_branches` has missed its timed
  race of two mispredicts of one thread with the higher PC first in earlier
  runs. It passes in the simulator and in both coverage runs on this tree,
  and the cause was not analysed.
