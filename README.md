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
one pool of eight jobs (`dv/README.rst`, Continuous integration). `.ci/run`
installs the cross assembler, the device-tree compiler and Spike, and runs
it. The tool commands are defined in `tools/tools.mk`, and `tools/README.rst`
says which tool runs each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bsm_core.f`, waivers in `rtl/bsm_lint.vlt` |
| `make elab` | Checks the elaborated core for latches, loops and driver faults |
| `make test` | Unit testbenches, the reference model against Spike, the top-level programs, the split-mode throughput report, a small upset sample and the mutants |
| `make test-top` | Every top-level program, split and redundant (`dv/README.rst`) |
| `make coverage` | Line, branch and cover-point coverage of the top-level runs and unit testbenches under Verilator, exclusions in `dv/coverage/exclusions.tsv` |
| `make formal` | The SymbiYosys proofs at the proof sizes, known failing proofs in `dv/formal/known_issues.tsv` (`dv/formal/README.rst`) |
| `make ipc` | Single-thread IPC of each kernel, thread 1 idle |
| `make red-ipc` | Redundant-mode IPC of each kernel against thread 1 parked |
| `make upsets` | The full upset campaign, `UPSET_MODE=redundant` for redundant mode |
| `make synth` | Synthesis and timing of the full-size core at the slow corner, with cells and registers per unit |
| `make pnr` | Synthesis, layout and equivalence check of each unit (`PNR_UNITS`), the netlist simulation and the sign-off table (`syn/README.rst`) |
| `make gate-sim` | `isa` on the synthesized core from unknown flops, against the reference model |
| `make model` | The two protocol models (outside CI) |

Spike is taken from the Python package `spike` (version 0.0.5.dev20), which
carries a Spike binary. The device-tree compiler it needs and the cross
compiler are Debian packages.

The mutant table `dv/mutants/mutants.tsv` lists 30 deliberate test bugs.
Each is applied to a copy of the tree and run against its unit's test, which
must fail. Rows whose line was removed leave the table, and
`dv/mutants/draw.py` draws their replacements.

## Measured results

Each figure was measured with the make target named beside it, on the
full-size build.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unit testbenches | all pass | 12 of 12 pass | `make test` (unit-tests) |
| Reference model against Spike | all match | 3 of 3 programs match | `make test` (spike-check) |
| Top-level programs, split and redundant (directed, kernels, random, reset, start state, flush races, shared memory, mode switches, divergences, recoveries at performed accesses, map upsets in both copies) | all pass | 94 of 96 pass, the 2 known-issue runs fail on the replay bound | `make test-top` |
| Split-mode throughput over a 100,000-cycle window, each of the six kernel pairs | at least 1.5 IPC | sort+crc 1.55, sort+matmul 1.51, sort+listwalk 1.43 (missed), crc+matmul 1.65, crc+listwalk 1.58, matmul+listwalk 1.55 | `make throughput` |
| Single-thread IPC over a window, thread 1 idle: sort, crc, matmul, listwalk | none | 0.85, 0.96, 0.90, 0.79 | `make ipc` |
| Redundant-mode IPC against thread 1 parked: sort, crc, matmul, listwalk | at least 65% | 0.65 against 0.82 (80%), 0.83 against 1.17 (71%), 0.77 against 1.06 (73%), 0.62 against 0.74 (83%) | `make red-ipc` |
| Random single-bit upsets in maps, free lists, ROB and issue queues ending with matching state, redundant mode | at least 99% of 2,000 | 99.95% of 2,019 (the one counted as failed was never injected, see Known issues) | `make upsets UPSET_MODE=redundant` |
| The same, split mode | at least 99% of 2,000 | 99.95% of 2,019 (the same) | `make upsets` |
| Detection to restart fetch request of every thread | at most 24 cycles | 3 cycles for the first thread, 4 for the later one, in both campaigns | `make upsets` |
| Worst setup slack at 2353 ps, slow corner, before layout | 0 ps or better | -692 ps (missed) | `make synth` |
| Cells and registers (per unit in `build/synth/units.rpt`) | none | 728,064 and 105,438 | `make synth` |
| Mutants killed or proved equivalent | all but at most two waived | 28 of 30, M13 and M32 waived | `make test` (mutants) |
| Line and branch coverage of `rtl/` under Verilator, 33 exclusions with reasons | at least 90% each | 99.6% of lines, 98.6% of branches | `make coverage` |
| Corner cover points of the test plan | all hit | 15 of 18 (`c_diverge_in_drain`, `c_map_both_copies` and `c_mispredict_diverge` missed) | `make coverage` |
| Formal proofs at the small size: register ownership (7 steps), retirement order, store release (10 steps), replay flush and restart (unbounded) | all pass | 5 of 5 | `make formal` |

The throughput figure counts the cycles of a window in which both kernels
loop on fresh input (`dv/README.rst`, Throughput measurement). The protocol
models (`make model`) find no error. Their states, rules and run times are
given in the specification (Protocol models).

## Known issues

- Split-mode throughput of sort with listwalk is 1.43 IPC against the target
  of 1.5 (`make throughput`), while the other five kernel pairs meet it. The
  last timing round, which delays a head-only micro-op's issue by one cycle
  and a counter-table write by one cycle, took up to 0.02 IPC off a pair
  (sort+matmul from 1.53 to 1.51). Sort
  and listwalk have the lowest single-thread IPC of the four kernels
  (`make ipc`). The BTB, which has one port, still drops updates when its
  update queue is full.
- The core misses 425 MHz by 692 ps of setup slack before layout
  (`make synth`), after three rounds of timing fixes (-1525 ps to -732 ps on
  the split-mode core, -1802 ps once redundant mode was added, -826 ps after
  the last round, and -692 ps on this tree, whose counters share the fetch
  unit's prefix adder; the path list differs between the two runs). The last round put registers in front of the counter table's macro
  pins, picks the next fetch block a cycle ahead, takes the issue queues'
  head check a cycle early, and counts `minstret` a cycle late. The worst
  paths now run inside the load/store unit from the ordering marks (-692 ps),
  from the load queue through the load wakeup into the issue queues'
  operands (-684 ps), from the fetch slots into fetch (-677 ps), from the
  store queue into rename and fetch (-675 ps), from thread select's in-flight
  counts into fetch (-609 ps) and through the divider into the
  multiply/divide writeback (-598 ps). Layout (`make pnr`), netlist
  equivalence and hold timing have not been run.
- A recovery flush is not issued while an AMO, SC or device access waits for
  its response, so in that case the replay bound counts from the response.
  The rule of the architecture's revision, which restarts fetch within the
  bound and delays only the rebuild, is not built. The top-level runs
  `recover_access` and `recover_access_red` raise a recovery in the cycle in
  which an AMO that misses, or a late device load, is accepted, and see the
  restart fetch requests 36 to 39 cycles after the detection against the
  bound of 24. They are listed in `TOP_KNOWN_ISSUES` (`dv/top.mk`), so
  `make test-top` reports them without failing.
- Mutants M13 and M32 are waived (`dv/mutants/waivers.tsv` gives the
  reasons). Neither has an equivalence proof.
- Under Verilator the coverage run of `irq_amo` fails the interrupt bound of
  64 cycles (`doc/interface.rst`, Interrupts). An interrupt that rises while
  an AMO waits for a data miss is taken only after the instruction fetched
  again after the AMO reaches the head, and that fetch missed as well. The
  run passes in the simulator, whose fetch misses differ. `make coverage`
  lists it in `COV_KNOWN_ISSUES` and does not fail on it.
- No top-level run meets a mispredict flush with a divergence flush in one
  cycle. The runs of `make diverge-sweep` report no such meeting, and the
  cover point `c_mispredict_diverge` is missed. The flush arbiter's unit test
  drives a recovery and mispredicts of both threads in one cycle.
- The cover points `c_diverge_in_drain` and `c_map_both_copies` are missed by
  `make coverage`. The runs `diverge_switch` and `upset_map_both`, which aim
  at these cases in the simulator, are not in the coverage set.
- The replay-bound proofs assume a fetch memory that answers within 6 cycles
  and give 11 cycles from detection to restart request. With the fetch
  model's 30 to 46-cycle misses, a second recovery that arrives while the
  first restart request still misses can find the restart identifier busy,
  and the bound of 24 cycles is not shown for that case.
- The ownership proof is bounded to 7 steps from reset (two cycles of
  renaming) and covers the free lists and register state with the maps
  modelled in its harness. Its induction step was not decided within 30
  minutes. The store-release proof is bounded to 10 cycles, and for device
  stores, AMOs and SCs it shows only that thread 0's copy is sent.
- The split of the load/store unit and of rename has no finished equivalence
  proof. The unit test logs and the cycle counts of every top-level run were
  the same as before the split.
- In each full upset campaign one run's program ended before its last upset
  was injected, because programs finish sooner with the fetch model that
  answers in any order, which the campaigns now use. The campaign counts such
  a run as one failed upset, so each figure is 99.95% of 2,019 upsets with no
  upset on the miss list. The gap between upsets (1,400 cycles) was not
  shortened after this run.
- `.ci/run` took 52 minutes on 8 cores, with other measurement runs beside
  it, against the half hour that CI aims at. The top-level runs, the
  throughput windows and the Verilator builds of the coverage step take most
  of it.
- If `MODE` is written in the cycle right after a divergence is injected, the
  drain flush removes the wrong result before it is compared, and the mode
  model, which still expects a replay, fails the run. `diverge_switch` writes
  12 cycles after the injection.
- The specification lets a trap of the thread that caused a recovery restart
  a waiting mode switch, while the store-release model restarts it only when
  the replayed pair retires. With the trap rule added, the model finds an
  interrupt after a divergence that lets the switch drain, so the replayed
  pair retires unchecked in split mode. The model keeps the stricter rule.
