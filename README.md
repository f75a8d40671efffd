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
| `make lint` | Verilator `-Wall` and slang on `rtl/bsm_core.f` |
| `make elab` | Checks the elaborated core for latches, loops and driver faults |
| `make test` | Unit testbenches, top-level tests and the mutants of units whose tests pass |
| `make model` | The two protocol models (outside CI) |

## Measured results

No figure has been measured yet.

## Known issues

- Redundant mode, the commit comparator, pair operations and mode switching
  are not built. Writes to `MODE` are refused with `pslverr_o`.
- The upset campaign, the throughput targets, coverage, formal proofs, the
  full mutant set, synthesis timing and layout have not been run.
