# Boyle-SMT

Boyle-SMT is a two-thread out-of-order RV64IMA_Zicsr_Zifencei execution core
with M and U modes for automotive safety processors. It renames three
instructions per cycle into 128 physical registers and tracks them in a
96-entry reorder buffer. Its threads run as two harts (split mode) or, in a
later release, as a redundant pair whose results a commit comparator checks
before they retire.

```
            +-------------------------- bsm_core ---------------------------+
 fetch  <-->| bsm_fetch --> bsm_thread_select/bsm_decode --> bsm_rename     |
 port       |  BTB, gshare,        (_de)                  (_rn1, _rn2)       |
            |  return stacks                                  |              |
            |                                                 v (_ds)        |
            |        +---------------+----------------+----------------+     |
            |        | bsm_rob       | bsm_issue_queue A, B, M          |     |
            |        | (96 entries)  +----------------+----------------+     |
            |        |               | bsm_regfile + bsm_bypass (_rf)   |     |
            |        |               +------+--------+--------+--------+     |
            |        |               | ALU0 | ALU1   | muldiv | bsm_lsu|<--> data
            |        |<-- complete --+------+--------+--------+--------+     port
            |        +--> retire --> rename, LSU, CSR, fetch                 |
            | bsm_csr (M/U per thread)   bsm_redundancy + bsm_apb_regs <---->| APB,
            +----------------------------------------------------------------+ faults
```

## Features

- Two threads with per-thread PC, 512-entry BTB, gshare with a 12-bit history
  per thread, 8-entry return stacks and ICOUNT fetch choice.
- Three-wide decode, rename and retirement, 96-entry reorder buffer in
  per-thread partitions, precise exceptions and interrupts.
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
- Recovery flush, replay counting with a fatal stop, retirement watchdog and
  an APB register block for status, error syndromes and counters.

## Documents

| Document | Content |
| --- | --- |
| `doc/specification.rst` | Behaviour of the core, error handling, protocol models |
| `doc/interface.rst` | Ports, protocols and APB registers |
| `doc/units.rst` | Interfaces and timing between the units |
| `doc/design_review.rst` | Review findings and their fixes and tests |
| `dv/README.rst` | The testbench and how to run it |
| `tools/README.rst` | Tool versions and which tool runs each step |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and
`make test`. `.ci/run` installs the cross assembler and runs it. The tool
commands are defined in `tools/tools.mk`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bsm_core.f`, waivers in `rtl/bsm_lint.vlt` |
| `make elab` | Checks the elaborated core for latches, loops and driver faults |
| `make test` | Unit testbenches, the reference model against Spike, the top-level programs, the throughput report, a small upset sample and the mutants |
| `make test-top` | Every top-level program (`dv/README.rst`) |
| `make ipc` | Single-thread IPC of each kernel |
| `make upsets` | The full upset campaign |
| `make synth` | Synthesis and timing of the full-size core at the slow corner |
| `make model` | The two protocol models (outside CI) |

Spike is taken from the Python package `spike` (version 0.0.5.dev20), which
carries a Spike binary. The device-tree compiler it needs and the cross
compiler are Debian packages. `.ci/run` installs all three.

The mutant table `dv/mutants/mutants.tsv` lists 30 deliberate test bugs.
Each is applied to a copy of the tree and run against its unit's test, which
must fail.

## Measured results

Each figure was measured with the make target named beside it, on the
full-size build in split mode.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Top-level programs (directed, kernels, random, reset, start state) | all pass | 19 of 35 pass (see the known issues) | `make test-top` |
| Single-thread IPC, thread 1 idle: sort, crc, matmul, listwalk | none | 0.73, 0.89, 0.91, 0.56 | `make ipc` |
| Split-mode throughput, sort with crc and matmul with listwalk | at least 1.5 IPC | 1.12 and 0.99 (missed) | `make test` (throughput) |
| Random single-bit upsets in maps, free lists, ROB and issue queues ending with matching state | at least 99% of 2,000 | 100% of 2,020, split mode | `make upsets` |
| Detection to restart fetch request | at most 24 cycles | at most 19 cycles (runs fail, see the known issues) | `make test-upsets` |
| Worst setup slack at 2353 ps, slow corner, before layout | 0 ps or better | -732 ps (missed) | `make synth` |
| Cells and registers (per unit in `build/synth/units.rpt`) | none | 698,731 and 100,641 | `make synth` |
| Mutants killed or proved equivalent | all but at most two waived | 29 of 30, one waived | `make test` (mutants) |
| Protocol models | no error | both models, no error | `make model` |

The throughput figure counts every cycle of the run, including the tail in
which only the longer kernel is left. While both kernels run, each thread
retires about 0.58 instructions per cycle.

## Known issues

- Redundant mode, the commit comparator, pair operations and mode switching
  are not built. Writes to `MODE` are refused with `pslverr_o`, so the
  redundant-mode throughput target, the redundant-mode upset campaign and the
  design-review cases that need redundant mode have not been run.
- Split-mode throughput is 1.12 and 0.99 IPC against the target of 1.5
  (`make test`). Counted over the cycles in which both kernels run, decode
  finds nothing to send in 40% to 46% of cycles, almost always because both
  fetch queues are empty. Fetch responses return in request order, so a
  fetch miss of one thread stalls both, and 16% of fetch requests are killed
  by a taken-branch redirect in the cycle they are sent. The counter table
  takes its updates only in cycles without a fetch read and drops them when
  its queue is full, so a busy fetch loses most branch training. Two changes
  were tried and not taken: holding fetch to drain the update queue (better
  without fetch misses, worse with them) and suppressing the killed request
  (1.20 and 1.01, but it puts the redirect logic in front of the fetch
  port's valid output).
- The core misses 425 MHz by 732 ps of setup slack before layout
  (`make synth`). The flush broadcast now leaves from a register, the kill
  no longer reaches the execute data enables or the bypass select, and
  thread select works from a registered room. The worst paths left are the
  sign fix of the divider's last cycle into the writeback register (-732 ps),
  the thread choice into the fetch-queue shift (-615 ps), the data response
  identifier through the load confirm into the issue-queue sources
  (-595 ps), the cycle counter of the CSR unit (-493 ps) and the checkpoint
  release into the issue-queue payload masks (-490 ps). Layout,
  equivalence and hold timing have not been run.
- A store's ordering mark is sent to the reorder buffer through a one-per-cycle
  arbiter that favours thread 0. A long burst of thread 0 marks could in
  principle delay a thread 1 mark past the retirement of the marked load,
  which would then retire with stale data. No test has shown it.
- When an AMO, SC or device access waits for its response, a recovery flush
  waits too, so the 24-cycle replay bound then counts from the response. The
  bound holds for the first restart request. The second thread's restart
  request has come up to 30 cycles after the detection (`make upsets`),
  because a restart waits behind a fetch miss of the other thread.
- The elaboration check reports reads that can pass the end of arrays whose
  size is not a power of two (24 load-queue entries, 6 checkpoints). The
  indices stay in range in operation, but the netlist gives any value there.
- No test shares memory between the two harts, so the load-load ordering
  rule, the reservation clearing by the other thread and a write by another
  master between LR and SC are not tested at the top level.
- The reference model checks interrupts only when the core takes them and
  takes access faults as the core reports them.
- Mutant M20 is waived: no output can tell it apart, but its equivalence
  proof has not completed a run. M12 and M14 are proved equivalent with
  Yosys's equivalence passes rather than eqy, which ran out of memory on the
  whole fetch unit.
- The flush broadcast now leaves from a register, one cycle after its cause.
  The load/store unit still keeps an LR reservation only when the atomic
  retires in the cycle of the flush, so the reservation is cleared by the
  thread flush that an LR retires with. The top-level programs `atomics`,
  `store_amo`, `store_amo_stall`, `reset_random` and the twelve random
  programs fail at their first SC after an LR until the load/store unit
  takes the retiring atomic one cycle late. With that one-line change all
  sixteen programs pass.
- The recovery controller releases retirement in the cycle in which the
  recovery flush is broadcast, so a thread can retire past a detected error
  before the flush removes it. The CI upset sample (`make test-upsets`) fails
  all five runs (0 of 5, 72% of 18 upsets ending with matching state). With
  retirement held for one more cycle after the recovery, all five runs
  pass.
- The flush-arbitration tests of `dv/unit/redundancy` expect each flush and
  checkpoint release in the cycle of its cause, so that testbench fails until
  it follows the registered broadcast. `dv/unit/flush` tests the arbiter with
  the new timing.
- Coverage, formal proofs and layout are not built yet. The requirements add
  them once every unit, redundancy included, runs at the top level.
