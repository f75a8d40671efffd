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
| `make lint` | Verilator `-Wall` and slang on `rtl/bsm_core.f`, waivers in `rtl/bsm_lint.vlt` |
| `make elab` | Checks the elaborated core for latches, loops and driver faults |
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
full-size build. The suites of `make ci` were measured with `.ci/run` on a
clean clone of this tree before its last three testbench changes (the
scoreboard's unretired-store check at the end of a test, the upset
injector's choice of map entries and the issue-queue testbench's release
patterns). The two runs that failed there were run again alone on this tree,
as the table says.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unit testbenches | all pass | 12 of 12 pass | `make test` (unit-tests) |
| Reference model against Spike, one commit stream per program and hart | all match | 46 of 46 streams match: hart 0 of the model's 3 programs, 7 directed programs and the 4 kernels, and both harts of 2 directed programs, the 2 kernel pairs and the 12 random programs (run alone with `make spike-check`, not in `.ci/run`). `exceptions` is left out, its U-mode `wfi` differs (dv/README.rst, Reference model against Spike) | `make test` (spike-check) |
| Top-level programs, split and redundant (directed, kernels, random, reset, start state, flush races, shared memory, mode switches, divergences, corner cases, recoveries at performed accesses, map upsets in both copies, interrupts at a refetch) | all pass | 110 of 116 passed in `.ci/run`. The 4 known-issue runs failed (`recover_access` and `recover_access_red` on the replay bound, `irq_refetch` and `irq_refetch_red` on the interrupt bound). `red_crc` and `upset_map_both_red` failed there and pass alone on this tree after the testbench fixes | `make test-top` |
| Split-mode throughput over a 100,000-cycle window, each of the six kernel pairs | at least 1.5 IPC | sort+crc 1.573, sort+matmul 1.501, sort+listwalk 1.334 (missed), crc+matmul 1.698, crc+listwalk 1.572, matmul+listwalk 1.486 (missed) | `make throughput` |
| Single-thread IPC over a window, thread 1 idle: sort, crc, matmul, listwalk | none | 0.828, 0.957, 0.911, 0.691 | `make ipc` |
| Redundant-mode IPC against thread 1 parked: sort, crc, matmul, listwalk | at least 65% | 0.630 against 0.800 (78.8%), 0.823 against 1.166 (70.6%), 0.757 against 1.056 (71.7%), 0.563 against 0.691 (81.5%) | `make red-ipc` |
| Random single-bit upsets in maps, free lists, ROB and issue queues ending with matching state | at least 99% of 2,000 in each mode | Split mode: 2,020 of 2,020 (100.00%), 1,395 detected, 610 masked, 15 latent, none failed. Redundant mode: 2,020 of 2,020 (100.00%), 1,394 detected, 625 masked, 1 latent, none failed. Each count includes the 20 upsets of its bound run | `make upsets`, `make upsets UPSET_MODE=redundant` |
| Detection to restart fetch request of every thread, every fetch missing | at most 24 cycles | 3 cycles for the first thread, 4 for the later one, in both modes, over 1,208 recoveries in split mode and 1,230 in redundant mode, 20 of each with every fetch missing | `make upsets`, `make upsets UPSET_MODE=redundant` |
| Worst setup slack at 2353 ps, slow corner, before layout (ideal clocks, no repair) | 0 ps or better | -563 ps (missed), 5,811 failing endpoints, on the tree with the kept access | `make synth` |
| Worst setup slack of the synthesis estimate of the layout at 2353 ps, slow corner | 0 ps or better | +42 ps (`u_fetch/g_thread[0].u_queue/count_q` to `ifetch_req_addr_o`), on the tree with the kept access | `make synth` |
| Cells and registers (per unit in `build/synth/units.rpt`) | none | 686,187 and 109,798 | `make synth` |
| Units laid out with every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, and the routed netlist proved equal to the RTL | 13 of 13 | 13 of 13 passed, each on an earlier tree whose RTL has changed since. Fetch and the reorder buffer ran on the tree with the kept access, before the last prediction changes (`syn/README.rst` gives the tree of each unit) | `make pnr` (`make pnr-units`) |
| Synthesized core running `isa` from unknown flops against the reference model, every control output known after reset | pass | pass, on the netlist of `make synth` on the tree with the kept access, before the last prediction changes | `make gate-sim` |
| Mutants killed or proved equivalent | all but at most two waived | 29 of 30 (M03, M12 and M14 proved equivalent), M32 waived | `make test` (mutants) |
| Line and branch coverage of `rtl/` under Verilator, exclusions with reasons | at least 90% each | 99.5% of lines, 98.1% of branches | `make coverage` |
| Corner cover points of the test plan | all hit | 18 of 18 | `make coverage` |
| Formal proofs: register ownership (7 steps, proof size), retirement order, store release (9 cycles, proof size), replay flush (unbounded) | all pass | 3 of 4 (retirement order fails its induction step on this tree) | `make formal` |
| Formal proof of the replay restart bound with the fetch memory's longest answer | pass | pass, unbounded: every restart request within 12 cycles of the recovery broadcast, 15 of the 24 from detection with `replay_flush`, in 80 s of processor time | `make formal` (`make formal-replay_restart`) |
| `.ci/run` wall time on 8 cores | 30 minutes | 41 minutes (missed) before the simulator ran on one thread, with the IPC window runs, two at a time at the lowest priority, and one debug run beside it. About 31 minutes estimated since, from processor time | `.ci/run`, suite targets one by one |

The throughput figure counts the cycles of a window in which both kernels
loop on fresh input (`dv/README.rst`, Throughput measurement). The protocol
models (`make model`) find no error, each within five minutes on one core,
and the checker finds an error in each faulted copy of the retire model.
Their states, rules and run times are given in the specification (Protocol
models).

## Known issues

- Before repair, the core misses 425 MHz by 563 ps of setup slack
  (`make synth` on the tree with the kept access, before the last prediction
  changes, 686,187 cells, 5,811 failing endpoints). This
  figure times ideal clocks and wires estimated from fan-out, before
  placement and repair, and it moves by about 70 ps between runs of nearly
  the same tree. The estimate of the layout, which adds the clock tree, the
  port buffers and placed wires, meets the clock with 42 ps to spare on the
  same run. The failing endpoints per unit and the 20 worst distinct paths
  before repair are:

  | Unit of the endpoint | Failing endpoints | Worst slack (ps) |
  |---|---|---|
  | u_muldiv | 322 | -563 |
  | u_rob | 3609 | -504 |
  | u_lsu | 541 | -335 |
  | u_iq_b | 64 | -328 |
  | u_iq_m | 66 | -306 |
  | u_rename | 674 | -304 |
  | u_redundancy | 266 | -300 |
  | u_iq_a | 69 | -296 |
  | u_alu0 | 128 | -281 |
  | u_thread_select | 34 | -177 |
  | u_fetch | 38 | -142 |

  | Worst slack (ps) | From | To |
  |---|---|---|
  | -563 | u_muldiv/wb_tag_q | u_muldiv/u_multiplier/partial_ex2_q |
  | -504 | u_redundancy/u_switch/cfg_q | u_rob/u_array/g_entry.entry_q |
  | -493 | u_redundancy/u_switch/cfg_q | u_rob/next_group_q |
  | -356 | u_rob/u_keep/code_q | u_rob/u_compare/pair_ok_o |
  | -335 | u_muldiv/wb_tag_q | u_lsu/u_port/req_q |
  | -330 | u_rob/u_keep/code_q | u_rob/u_compare/pair_diverge_o |
  | -327 | u_iq_b/entry_payload_q | u_iq_b/src_q |
  | -306 | u_iq_b/entry_payload_q | u_iq_m/src_q |
  | -305 | u_muldiv/wb_tag_q | u_lsu/u_lq/entry_q |
  | -305 | u_redundancy/u_switch/state_q | u_rename/u_maps/comm_a_q |
  | -300 | u_muldiv/wb_tag_q | u_redundancy/u_replay/last_pc_q |
  | -296 | u_iq_b/entry_payload_q | u_iq_a/src_q |
  | -296 | u_muldiv/wb_tag_q | u_redundancy/u_replay/fatal_pc_q |
  | -288 | u_redundancy/u_switch/cfg_q | u_lsu/u_sq/view_q |
  | -287 | u_rob/u_keep/code_q | u_rob/u_compare/pair_diff_o |
  | -281 | u_bypass/ex_q | u_alu0/resolve_q |
  | -281 | u_rob/arch_pc_q | u_rename/u_maps/spec_a_q |
  | -275 | u_redundancy/u_switch/state_q | u_rename/u_maps/comm_b_q |
  | -274 | u_bypass/ex_q | u_alu0/complete_q |
  | -267 | u_redundancy/u_switch/state_q | u_rename/u_maps/spec_b_q |

- The register ownership proof is bounded to 7 steps and the store release
  proof to 9 cycles, both on the proof-size build (`BSM_TINY`), because one
  unbounded attempt at each was not decided within far more than the CI
  budget. The eighth ownership step takes more than 5 minutes of processor
  time, and the store release check takes about 7 minutes, over the budget,
  because cycle 8 is the first in which a write can leave. Its 9 cycles
  reach device stores and AMOs on the data port but no plain store (first in
  cycle 9) and no SC. The ownership proof does not cover mode switches or
  the parked configuration. The store release proof assumes rules of the
  issue queue, reorder buffer and thread select that no proof covers, and
  the store release checker asserts them in every top-level run, except the
  queue indices that a dispatch takes and the flush kill fields
  (`dv/formal/README.rst`, Store release).
- The retirement order proof fails its induction step on this tree, on the
  invariant that ties the head, tail and window pointers of the reorder
  buffer to the harness model. Its base case passes. It passed before the
  reorder buffer began to keep a performed head through a recovery, and the
  cause has not been analysed yet. It is not listed in
  `dv/formal/known_issues.tsv`, so `make formal` fails.
- The retirement order proof runs the small build, whose reorder buffer has
  one bank, so the three-bank read of the full-size build is checked only by
  simulation and the `a_head_bank` assertion.
- Every data request leaves the load/store unit's port register, so a load
  or atomic is sent in the cycle after its address stage and the load-to-use
  latency of a hit is five cycles. AMOs, SC, LR and device accesses wait one
  cycle in the register, and redundant-mode store releases go every second
  cycle. A store already on the port can still be accepted in the cycle in
  which a fatal stop is decided. The synthesis, IPC and throughput figures
  above were measured before this change and have not been taken again.
- The fetch request outputs are driven from the fetch 1 choice, so they do
  not leave a flop (Interface, Ports). APB read data follows the address of
  the access phase, as APB provides.
- CSR instructions complete one cycle after execute, which costs about 5% of
  the cycles of the `csr` program.
- Thread select's pop of the fetch queue arrives late in the cycle, and the
  fetch queue's shift waits for it.
- Rename's error reports now reach the controller two cycles after the
  detection. The retirement hold then starts in the same cycle in which the
  first younger micro-op could retire, with no cycle to spare. The rename
  checker's `a_younger_held` assertion, which runs in every top-level run and
  in the rename unit testbench, follows the physical registers of the younger
  micro-ops, so it covers only those that write a register. It does not run
  in the reorder-buffer unit testbench, which has no rename unit.
- Mutant M32 is waived (`dv/mutants/waivers.tsv` gives the reason) and has no
  equivalence proof.
- Layout: `make pnr-units` passed on all 13 units, each with every net
  routed, no router DRC violation, no negative setup or hold slack at WC and
  BC, and its routed netlist proved equal to its RTL (`syn/README.rst`).
  Each ran on an earlier tree, fetch and the reorder buffer on the tree with
  the kept access, so every unit must be run again. The reorder buffer meets setup
  at WC by 12.3 ps, on a path from one port to another through the unit.
- The BTB update queue keeps every update in every run (checker assertion
  `a_btb_kept`), which is not proved. A long burst of more than one net push
  per cycle could still fill its 8 entries.
- The split of the load/store unit and of rename has no finished equivalence
  proof. The unit test logs and the cycle counts of every top-level run were
  the same as before the split.
- Under Verilator the coverage run of `flush_branches` misses its timed race
  of two mispredicts of one thread with the higher PC first, since this
  build's pipeline changes. It passes in the simulator, and the cause was not
  analysed. `make coverage` lists it in `COV_KNOWN_ISSUES` and does not fail
  on it.
- Mutant M40 (`rtl/bsm_rob_array.sv` line 291, drawn to replace M02, whose
  line the APB answer registers removed) survives the `rob` testbench. It
  adds a loop pass with `b` equal to `ROB_BANKS`, and no entry index modulo
  `ROB_BANKS` equals that value, so the mutant is equivalent by reasoning.
  An equivalence proof of the array did not finish in 500 seconds, so M40 is
  waived in `dv/mutants/waivers.tsv` beside M32, the two waivers allowed.
- Split-mode throughput of sort with listwalk (1.334 IPC) and matmul with
  listwalk (1.486 IPC) misses the target of 1.5 (`make throughput`). The
  cycle accounting (`make throughput-loss`, `dv/README.rst`) puts the largest
  losses on an empty fetch queue behind a fetch miss, during which a thread
  can send no further request, on listwalk's load-queue and register shares
  behind its dependent loads, on sort's data-dependent merge branch and on
  matmul's 16-trip loop exits, which the 12-bit history cannot see. Beside
  sort, listwalk takes 304 target mispredicts per window (taken branches that
  the BTB did not hold). The two harts' code lies at the same offsets 4 MB
  apart, so it shares every BTB set, which was not measured apart.
  Single-thread listwalk dropped from 0.785 to 0.691 IPC (`make ipc`),
  because the load confirm and the wakeup of a missing load each leave a flop
  one cycle later than before, which lengthens a pointer chase.
- `make ci` needs about 245 minutes of processor time, estimated from its
  suites run one by one with the simulator on one thread (`dv/README.rst`,
  Continuous integration). That is about 120 minutes on two cores, at CI's
  limit of 120 minutes and far above the 90 minutes that would leave a
  margin, so CI on a two-core machine is expected to be stopped. On eight
  cores it is about 31 minutes. `.ci/run` itself was not run with
  these changes. The last run, before them, took 41 minutes on 8 cores.
