Design review
=============

The architecture was reviewed before design work against the requirements
and the plan alone. Concrete cases were worked through it, and each fault
below was reported with its failing case. A second reading of the plan added
R2-1 to R2-6, and the review of the revisions after the first full-size build
added RV-1 to RV-7. The revisions for timing closure added RI-1, and their
review added CL-1 to CL-5. The review of the revisions for release added
FE-1 on the reorder buffer and FE-2 to FE-5 on the front end. TS-1 is the
clock miss that those revisions address. The corner cases that the
requirements name are listed as CC-1 to
CC-6 with the runs that reach them, and IR-1 is the fault that the runs of
CC-5 found in the built rule. The rule changes after release 1.0 (the
interrupt hold in the performing cycle and at a moving architectural PC, the
pair interrupt at a head that differs in completeness, and the comparison of
the head pair before it completes) were reviewed in the same way and added
PR-1 to PR-5. PF-1 and PF-2 are faults that top-level runs with one copy's
instruction word changed at its first fetch found in those rules. PR-2 was
corrected for what runs of device accesses in a row showed, and PR-5 for
PF-2. SW-1 is the timing fault of the mode switch's stop step found by the
synthesis of the whole core, and the review of its fix, the access stop,
added SW-2 to SW-5.

The table gives the fix that the specification now contains and the test or
run that covers it. Where a case is covered only in part, or a covering run
or proof fails, the row says so, and the known issues of the README list it
too.

.. list-table::
   :header-rows: 1
   :widths: 8 34 8 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OP-1
     - With one thread retiring every cycle, the compare stage read the same
       head entries again while retirement moved the head, so a group retired
       twice and freed its previous registers twice.
     - High
     - The compare stage reads at a look-ahead pointer that assumes full
       retirement and rereads with one bubble otherwise.
     - ``dv/unit/rob`` (36 instructions retire in 12 cycles, and back-to-back
       three-wide pair groups), top-level ``wide`` program and the ``red_``
       kernels, ownership assertion in the rename checker, the
       ``retire_order`` proof, and ``retire_pipeline.m``, which fails when
       the compare group is read at the old head. That model took 1,496 s on
       a loaded machine, past the five-minute limit of ``make model``, which
       then counts it as failed.
   * - OP-2
     - A pair asleep in ``wfi`` retired nothing, the watchdog fired three
       times at one PC and the core stopped with a fatal fault.
     - High
     - The watchdog does not count cycles in which the oldest instruction is
       a waiting ``wfi``.
     - ``dv/unit/redundancy`` watchdog with WFI, top-level ``interrupts``
       program (a ``wfi`` longer than the watchdog limit) and
       ``switch_irq_redundant`` (the pair in ``wfi`` for many watchdog
       periods)
   * - OP-3
     - In ``sw`` then ``amoadd`` to one address, the AMO reached memory while
       the retired store still sat in the store queue and read the old value.
     - High
     - Head-only memory operations wait until every committed store of their
       thread has been accepted.
     - Top-level ``store_amo`` and ``store_amo_stall`` programs
   * - OP-4
     - Both copies of an AMO sit in queue M, which issues one operation per
       cycle, so requiring both in one cycle deadlocked the first atomic in
       redundant mode.
     - High
     - AMOs, LR, SC, CSR and device accesses are pair operations. The first
       copy waits in its unit, the second is compared with it, and the
       operation is done once and written to both.
     - ``dv/unit/lsu`` pair cases with the copies far apart in both orders,
       ``dv/unit/csr`` pair accesses, top-level ``diverge_pair_amo``,
       ``diverge_pair_lrsc`` and ``diverge_pair_device`` and every ``red_``
       run
   * - OP-5
     - Only one copy issued a load ahead of an older store with an unknown
       address, so its refetch made the pair disagree on every replay and the
       run ended fatal.
     - High
     - Refetch marks are handled in each copy by a thread flush of that copy
       before comparison.
     - ``dv/unit/rob`` (a refetch mark on one copy flushes that copy only),
       top-level ``red_order`` (thread 0's copy of a load is refetched after
       an ordering mark and thread 1's copy never is, with no replay)
   * - ER-1
     - An interrupt or recovery flush after an AMO's request was accepted
       removed the AMO, and it ran a second time after the handler.
     - High
     - An AMO, SC or device access counts as performed once its request
       enters the data port's register. From then on it cannot be flushed,
       no interrupt is taken while its response is outstanding, and it
       retires with its response.
     - Top-level ``irq_amo`` program, ``recover_access`` and
       ``recover_access_red`` (a recovery as each AMO is accepted, every AMO
       performed once), ``dv/unit/rob`` interrupt behind an incomplete AMO
   * - ER-2
     - A flipped speculative free-list pointer handed out a register holding
       a committed value, the pair agreed on the corrupted state and every
       replay diverged.
     - High
     - Parity on free-list entries, pointers and their checkpoint copies, and
       an allocated bit per register checked at every pop and free.
     - ``dv/unit/rename`` pointer and entry upsets, ownership assertion in
       the rename checker, the upset sample of ``make test-upsets`` and the
       campaign of ``make upsets`` (not run on this tree, see BU-5). The
       ``ownership`` proof is bounded to 7 steps on the proof-size build and
       leaves out mode switches and the parked configuration.
   * - ER-3
     - A corrected map entry was written back a cycle after rename had
       written a newer mapping to it, which undid the newer mapping.
     - High
     - The write-back is cancelled when rename, a restore or a flush writes
       the entry first.
     - ``dv/unit/rename`` scrub racing a rename write
   * - ER-4
     - Each copy read an interrupt controller's claim register, so the copies
       disagreed and a claim was lost. Replays and wrong-path loads repeat such
       reads too.
     - High
     - A device region whose accesses execute at the head, are never
       speculative and are sent once.
     - Top-level ``device`` program, and ``diverge_pair_device`` for a
       device read across a replay
   * - ER-5
     - Finishing a mode switch after a replay re-ran the divergent pair on
       one thread unchecked, and waiting for the drain broke the replay bound.
     - Medium
     - The replay runs in the current mode within the bound, the switch stays
       pending, and the drain starts again once the pair has retired.
     - ``dv/unit/redundancy`` (a recovery during the drain, a persistent
       divergence during the drain), top-level ``diverge_drain`` and
       ``diverge_drain_persistent`` (a switch request that meets a running
       replay)
   * - BU-1
     - Estimates gave a redundant pair 46% of single-thread throughput on
       matrix multiply, short of the 65% target.
     - High
     - Speculative load wakeup and a data model whose misses merge. The ratio
       is measured on every kernel once redundant mode runs.
     - ``make red-ipc`` (``red_`` against ``parked_`` kernels), figures in
       the README
   * - BU-2
     - Waking load consumers on data return gave a six-cycle load-to-use
       path and about 1.35 IPC for a list walk paired with CRC.
     - Medium
     - The request leaves the port register in the cycle after the address
       stage, with the store-queue search in parallel, and consumers wake
       speculatively for a hit (five cycles).
     - ``dv/unit/issue_queue`` speculative wakeup and cancel,
       ``dv/unit/lsu`` hit timing, ``make ipc``, ``make throughput``
       (``tp_crc_listwalk``). The throughput target is missed by sort with
       listwalk and matmul with listwalk, a known issue.
   * - BU-3
     - Checking payload parity before select put about 22 logic levels in the
       wakeup-select loop.
     - Medium
     - The parity error is registered per entry and the issued payload is
       checked again in register read.
     - ``dv/unit/issue_queue`` parity blocking, the issue queue's layout in
       ``make pnr-units``, which meets the clock, and ``make synth``, whose
       whole-core timing before repair still fails with issue-queue
       endpoints among the failing ones (a known issue, see TS-1)
   * - BU-4
     - With four sequential fetch requests outstanding and a 30-cycle miss,
       a restart request could not leave within the replay bound.
     - Medium
     - A thread's restart requests have identifiers of their own (RV-2,
       RI-1), so a restart never waits for a sequential request, of which
       up to four per thread are now outstanding. The bound counts the
       restart request being valid on the port.
     - ``dv/unit/fetch`` outstanding limits and restart slot, recovery bound
       in ``make test-upsets`` with every fetch missing, the fetch model's
       identifier checks in every top-level run, the ``replay_flush`` proof,
       and the ``replay_restart`` proof, which passes on the decoupled front
       end with a share of 6 cycles
   * - BU-5
     - Two thousand separate upset runs would take most of an hour.
     - Medium
     - Many upsets per long simulation, checked at retirement boundaries and
       sharded across cores.
     - ``make upsets`` and ``make upsets UPSET_MODE=redundant``, 2,020
       upsets each in 20 runs of 100 and a bound run of 20, 29 and 13
       minutes on two cores, and the 60-upset sample of ``make test-upsets``
       in CI.
   * - R2-1
     - A device load retired when its request was accepted. A younger
       instruction freed its register, which was reallocated and then
       overwritten by the late response. An error response could no longer
       be precise.
     - High
     - An accepted AMO, SC or device access completes and retires with its
       response, and nothing younger of its thread retires before it.
     - ``dv/unit/lsu`` device phase, top-level ``device`` program
   * - R2-2
     - A transient made one copy of a branch taken. The pair agreed on every
       compared field and retired with two different next PCs, so both
       replays failed and the core stopped.
     - High
     - The comparator also compares each pair's next PC, so a control
       transfer retires only when both copies agree on its outcome.
     - ``dv/unit/rob`` next-PC divergence, top-level ``diverge_branch``
   * - R2-3
     - ``lw flag; fence; lw data`` with the second load executed early and
       kept stale data after another hart's stores.
     - High
     - ``fence``, ``fence.i``, AMOs and LR with acquire retire with a
       refetch of the next instruction, and a load that executes after a
       younger load to overlapping bytes marks the younger one for refetch.
     - Top-level ``shared_mp`` and ``shared_corr`` programs, checked by the
       shared-region rules of the scoreboard
   * - R2-4
     - A mode-switch drain waited for a thread asleep in ``wfi`` and for
       redundant entries without partners, so it never ended.
     - High
     - The drain stops retirement at a boundary, flushes every unretired
       instruction of both threads, and waits only for committed stores and
       outstanding data requests.
     - ``dv/unit/redundancy`` sequencer cases, top-level ``switch_wfi`` and
       ``switch_traffic``
   * - R2-5
     - An upset in thread 0's store-queue entry after the pair agreed sent a
       value that the copies never agreed on.
     - High
     - At release, thread 0's entry is compared with thread 1's retained
       copy. A mismatch blocks the store and stops the core with a fatal
       fault.
     - ``dv/unit/lsu`` release-gate cases, top-level
       ``diverge_store_release``, ``release_protocol.m`` (``make model``),
       and the three bounded store release proofs, which reach the first
       release of a plain store (10 cycles), of a device store or AMO
       (9 cycles) and of an SC (12 cycles). Their concurrent twin checks
       every release in every top-level run.
   * - R2-6
     - Another master wrote a reserved lock location, and SC still succeeded
       because only the core tracked the reservation.
     - High
     - LR and SC are operations of the data port, and the memory system
       decides the SC result.
     - ``dv/unit/lsu`` atomics phase, top-level ``atomics`` and
       ``shared_lrsc`` programs (a store of the other hart and a write of a
       second bus master between LR and SC)
   * - RV-1
     - Thread 1's ``ecall`` flush and thread 0's mispredict were registered
       in one cycle. Ranking flush kinds across threads dropped thread 0's
       kill, so a wrong-path AMO reached the head and was performed.
     - High
     - One broadcast channel per thread with priority inside a thread only,
       and a head-only access checks its PC against the architectural PC
       before its request leaves.
     - ``dv/unit/flush`` (a trap of one thread in the cycle of the other's
       mispredict), ``dv/unit/lsu`` PC check, top-level ``flush_cross_amo``
       (memory shows the wrong-path AMO never performed)
   * - RV-2
     - Two fetch misses of a thread outstanding at a recovery held both of
       its identifiers, so the restart request waited about 29 cycles.
     - High
     - Each thread has a restart identifier that only the first request
       after a flush may take, and the port states its largest outstanding
       count.
     - ``dv/unit/fetch`` (recoveries while both of a thread's requests miss,
       restart request within the bound), ``make test-upsets`` recovery bound
       with every fetch missing, and the ``replay_restart`` proof, which
       passes on the decoupled front end
   * - RV-3
     - An AMO accepted in the cycle of a recovery was kept, but the rebuild
       read committed maps without its destination and freed its register.
     - High
     - The recovery flush is issued at once and keeps the performed access
       at its head, and fetch restarts at the access's next PC within the
       replay bound. The access retires with its response, and the rebuild
       starts only after that (CL-3), so the committed maps hold its
       destination when the rebuild reads them. Holding the flush back until
       the response, which missed the bound, is no longer done.
     - ``dv/unit/redundancy`` (the flush keeps a performed access and the
       rebuild waits for it), ``dv/unit/flush`` (restart after a kept
       access), ``dv/unit/rob`` (a kept AMO), ``dv/unit/lsu`` (a pair
       flushed after its access was performed), top-level ``irq_amo``,
       ``recover_access`` and ``recover_access_red`` (a recovery in the cycle
       in which an AMO or a device load with an error response is accepted,
       restart within 24 cycles of the detection, each AMO performed once and
       each error load trapped at itself), ``recover_access_held`` and
       ``recover_access_held_red`` (the same with the looser bound from the
       response), the ``recover_kept_<kind>`` runs of both modes (an SC, a
       device store and a late device load, and an AMO and a device load that
       each get an error response, each kept, with every restart request
       within the bound), and ``recover_kept_pair_upset`` (a map error of the
       pair reported while its AMO waits)
   * - RV-4
     - A mark written into the reorder buffer in the cycle of the ``_cm1``
       read was missed by that read, while the load/store unit's gate had
       cleared, so the marked load retired with stale data.
     - High
     - A load does not retire while a mark of its thread waits in the
       load/store unit or waited there in the ``_cm1`` read cycle, and the
       mark arbiter alternates between threads.
     - ``dv/unit/rob`` mark gate, ``dv/unit/lsu`` (a burst of thread 0 marks
       with a thread 1 mark waiting), mark assertion in the LSU checker
   * - RV-5
     - A wrong-path correction queued a map write-back that landed in the
       cycle of the delayed checkpoint restore and installed a freed
       register again.
     - High
     - A broadcast that restores or flushes a thread's maps cancels that
       thread's pending write-backs in the same cycle.
     - ``dv/unit/rename`` (the write-back racing the restore in both
       timings)
   * - RV-6
     - Two branches in one counter row trained from stale copies of the row
       and undid each other's update every iteration.
     - Low
     - Training writes only its own counter through the macro's write mask.
     - ``dv/unit/fetch`` (two branches of one row trained from one stale
       copy) and its read-during-write test of ``bsm_ram_1r1w``
   * - RV-7
     - A second pass of ``sort`` sorted its own output, so later windows
       measured an easy kernel.
     - Low
     - Every pass of a kernel starts from fresh input generated from a seed.
     - ``make throughput`` and ``make ipc`` windows
   * - CC-1
     - A branch of either thread resolved as a mispredict in the cycle in
       which its pair's divergence was reported, so a branch kill and a
       recovery flush met in one broadcast channel.
     - High
     - The recovery flush outranks the branch kill within a channel, the
       kill is dropped, and the branch resolves again after the replay.
     - ``dv/unit/flush`` (a recovery with mispredicts of both threads in one
       cycle), top-level ``mispredict_diverge_t0`` and
       ``mispredict_diverge_t1``, each of which fails unless a mispredict of
       its thread meets the report and ``c_mispredict_diverge`` is hit
   * - CC-2
     - A divergence was reported in the stop step of a switch out of
       redundant mode, and the drain would have run the diverged pair on one
       copy unchecked.
     - High
     - The replay runs in the current mode, the switch waits, and its drain
       starts again once the thread has retired a compared instruction,
       trapped or waited in ``wfi``.
     - Top-level ``diverge_switch`` (to split mode) and
       ``diverge_switch_parked`` (to parked), which require
       ``c_diverge_in_drain``, and ``diverge_mode_after_<n>`` (a ``MODE``
       write 1 to 12 cycles after the injection, checked by the mode
       model). A switch from split mode to redundant mode cannot meet a
       divergence, because nothing is compared in split mode.
   * - CC-3
     - The same map entry was corrupted in copy A and copy B, in split and
       in redundant mode.
     - High
     - One correctable bit in each copy is corrected, and two bits in both
       copies of a speculative entry start a recovery. A committed entry
       bad in both copies is fatal.
     - ``dv/unit/rename``, top-level ``upset_map_both`` (split),
       ``upset_map_both_red`` (redundant) and ``upset_map_both_double``,
       each of which checks its fault events, and ``upset_map_fatal`` and
       ``upset_map_fatal_red`` (a committed entry bad in both copies), which
       check the fatal stop and ``FATAL_CAUSE`` against the mode model
   * - CC-4
     - One thread held every reorder-buffer entry of its share while the
       other thread mispredicted.
     - Medium
     - Shares are per thread and a branch kill removes only its own thread's
       micro-ops, so the full thread neither blocks nor loses entries.
     - Top-level ``flush_rob_cap`` (split mode) and ``rob_cap_parked``
       (after thread 1 is parked and started again), which require
       ``c_rob_cap_mispredict``
   * - CC-5
     - An interrupt rose while an AMO, LR, SC, CSR access, ``fence`` or
       ``mret`` waited at the head with every fetch missing, and waiting for
       the refetch passed the 64-cycle bound.
     - Medium
     - An instruction that retires with a refetch is a retirement boundary,
       and a pending interrupt is taken in place of the refetch.
     - Top-level ``irq_refetch`` and ``irq_refetch_red``, and
       ``irq_refetch_<kind>`` and ``irq_refetch_<kind>_red`` for each kind
       alone, checked by the scoreboard's interrupt bound, the head monitor
       and the commit monitor. The pair takes every interrupt at one
       instruction, which ``switch_irq_redundant`` and the redundant runs
       check with ``c_irq_pair``. IR-1 gives the fault that both runs found
       first.
   * - CC-6
     - A replay came between a pair's LR and its SC, or while a pair's SC
       that the data port had accepted waited for its response.
     - Medium
     - Every recovery flush clears the LR reservation, so the SC after the
       replay fails in both copies with the same value and software retries.
       An SC that the data port accepted before the flush is kept and retires
       with the result that memory returned.
     - Top-level ``diverge_pair_lrsc``, which requires ``c_lrsc_replay``,
       ``recover_kept_sc`` and ``recover_kept_sc_red`` (a recovery while an
       SC waits for its response), ``lrsc_refetch`` and ``lrsc_refetch_red``
       (each kind of refetch between LR and SC), ``dv/unit/lsu`` atomics
       phase
   * - IR-1
     - With every data access and fetch missing, an interrupt that rose while
       an AMO or LR waited for its response was not taken when the access
       retired, because the outstanding access still blocked interrupts in
       its own retirement cycle. The access retired with its refetch, and an
       interrupt that rose while a thread waited for that refetch's fetch
       miss was taken only at the next instruction (78 cycles against the
       bound of 64 plus 2). While an interrupt was owed, the reorder buffer
       reported no free entry below a group already in flight.
     - Medium
     - The retirement of a CSR access, AMO, LR, SC or ``mret`` leaves the
       decision to the next cycle whenever ``mip`` and ``mie`` hold an
       interrupt, and that cycle takes it or refetches. A thread that holds
       no instruction takes a pending interrupt at its architectural PC, a
       pair only when both copies are empty. An owed interrupt keeps only the
       retired entry out of the free count.
     - Top-level ``irq_refetch`` (longest wait 42 cycles) and
       ``irq_refetch_red`` (44 cycles), ``irq_amo``, and ``dv/unit/rob``
       (interrupt in an empty thread and pair, the owed entry kept from
       dispatch), with the thread-select checker's room assertion
   * - CL-1
     - A load's consumer issued on the speculative wakeup, and with the hit
       outcome registered a cycle later, the consumer's own dependants issued
       on its wakeup before the miss was known and read a wrong value.
     - High
     - A micro-op selected on a speculative operand wakes its dependants only
       on the registered confirm, from its execute stage, so a miss cancels
       one level and never a dependant of a dependant.
     - ``dv/unit/execute`` (a hit and a miss under a chain of three dependent
       ALU operations in queue A, a dependant of a dependant on ALU 1 and a
       second consumer in queue B, and a miss whose consumer a branch kills
       at the cancel), the issue-queue checker's assertions that a
       speculative issue is confirmed and that no firm wakeup comes before
       the confirm, and the bypass checker's assertion that a cancelled
       micro-op never reaches execute
   * - CL-2
     - A pair diverged while a switch to split mode waited, its restart
       missed, the rebuild ended, and a rule that let a thread without work
       restart the drain ran the replayed pair in split mode unchecked.
     - High
     - A waiting switch restarts its drain only once the recovering thread
       has retired a compared instruction, trapped or waited in ``wfi``. A
       thread with a restart outstanding, a rebuild running or its replayed
       pair in flight has work.
     - Top-level ``diverge_switch``, ``diverge_switch_parked`` and
       ``diverge_drain_persistent`` (a fault that diverges every time ends
       fatal in redundant mode), ``diverge_switch_fatal`` and
       ``diverge_parked_fatal`` (the same with every restart request
       missing), ``diverge_mode_after_<n>``, the mode model and
       ``release_protocol.m``
   * - CL-3
     - A recovery kept an access whose response was an error. The access
       trapped instead of retiring, and a rebuild that waited for its
       retirement never started.
     - High
     - The rebuild starts when no kept access is left at any head, retired
       or trapped. Rename keeps the flushed thread's state until then, and
       dispatch waits for the rebuild.
     - ``dv/unit/redundancy`` (no rebuild while the access is kept, a rebuild
       once it has left), top-level ``recover_access`` and
       ``recover_access_red`` (four device loads with an error response, each
       kept and trapped), ``recover_kept_amo_error`` and
       ``recover_kept_device_error`` in both modes, rebuild assertions in the
       redundancy and replay checkers
   * - CL-4
     - An upset in the reorder-buffer entry of a kept access after its send
       reached the committed maps when the access retired.
     - Medium
     - The retirement fields of each head are copied at its first clean read
       into a SECDED-protected register per thread, so a sent access is
       copied by its first read after the send, and a kept access retires
       from the copy. An uncorrectable copy is fatal.
     - ``dv/unit/rob`` (the destination fields of a kept AMO's entry upset
       after the recovery, the AMO retires with the copied fields and no
       error), top-level ``upset_kept_amo`` and ``upset_kept_amo_red`` (a
       retirement field of an outstanding AMO's entry upset after the
       recovery, state checked against the reference model),
       ``upset_kept_copy`` and ``upset_kept_copy_red`` (one bit of the copy
       flipped, corrected and reported), ``upset_kept_copy_fatal`` and
       ``upset_kept_copy_fatal_red`` (two bits flipped, fatal stop, the
       AMO's response after the stop completes no entry)
   * - CL-5
     - A kept AMO retired with its refetch after the restart had been sent,
       so one recovery used two restart identifiers.
     - Medium
     - A kept access retires without its refetch.
     - ``dv/unit/rob`` (a kept AMO retires without a thread flush), top-level
       ``recover_access`` and ``recover_access_red`` (the scoreboard follows
       the retirement without a refetch), ``recover_kept_chain`` and
       ``recover_kept_chain_red`` (back-to-back recoveries at AMOs with every
       restart request missing, every restart within the bound)
   * - RI-1
     - A thread whose restart request still missed met a second recovery,
       because its partner had restarted on a hit and diverged again, and
       found its only restart identifier outstanding.
     - High
     - Each thread has two restart identifiers. Slot 4 takes the first
       request after any thread or recovery flush, and slot 5 a recovery's
       first request while slot 4 is outstanding (slots 2 and 3 before the
       fetch port grew to four sequential slots per thread). A recovery's identifier is
       answered within 70 cycles of its detection (24 to the request, 46 for
       the fetch memory's longest answer, stated in the interface
       specification), and two recoveries are more than 190 cycles apart
       (142 in the small build), so slot 5 is always free at a recovery.
     - ``dv/unit/fetch`` (a thread flush whose restart misses in slot 4, then
       a recovery whose restart takes slot 5 within the bound, in both
       threads), top-level ``recover_restart_ids`` and
       ``recover_restart_busy`` (recoveries in a row while thread 1's restart
       requests miss, and while a thread 1 restart after a refetch waits),
       the fetch model's identifier checks in every top-level run.
       The ``replay_restart`` proof models the pool and proves each
       restart request valid within 6 cycles of the recovery broadcast.
   * - TS-1
     - The second full-size build, with every feature, missed the 425 MHz
       clock by about 0.7 ns before layout.
     - High
     - Each long path is cut by a register, and the clock is not relaxed.
       A load's speculative wakeup is timed from its issue and its hit
       outcome comes from a register (CL-1). The ordering search registers
       its hit vector, and the retirement gate covers the added cycle. Fetch
       choice and the caps of dispersal use registered counts, each
       retirement slot reads one of three reorder-buffer banks, and the
       divider does one subtraction per cycle with registered results.
     - ``make synth``, which still misses the clock before repair (worst
       slack -547.8 ps, reported for information) while its estimate of the
       layout meets it by 44.1 ps, and ``make pnr-units``, in which every
       unit meets it at both corners (the load/store unit's layout predates
       its second store view). The reorder buffer missed it at WC by
       43.7 ps on a path between two ports until the fix of FE-1. The rules are covered by ``dv/unit/rob`` and
       ``dv/unit/lsu`` (mark gate, RV-4), ``dv/unit/thread_select`` (caps
       from registered room), ``dv/unit/execute`` (divider) and the
       reorder-buffer checker's ``a_head_bank`` assertion. The review of
       these revisions found no fault in the registered ordering search
       against the retirement gate, in stale dispersal counts at the caps,
       or in an interrupt pending at an AMO's retirement in redundant mode
       (``irq_refetch_amo_red``).
   * - FE-1
     - In redundant mode, ``sd t0,0(a0); sd t1,8(a0)`` in consecutive compare
       groups. A store view registered in the cycle before ``_cm1`` still
       names the first store while the second is compared, so the second
       store would be released uncompared, or a false divergence would
       repeat at every replay and end fatal.
     - High
     - The store queue registers the views of each thread's two oldest
       stores not yet retired, each with its reorder-buffer and store-queue
       index. The comparator compares them in ``_cm1`` and registers each
       outcome with the indices. ``_cm2`` uses an outcome only for the store
       pair that it names, and a store pair with no such outcome waits and
       never diverges.
     - ``dv/unit/rob`` (store divergence case, both views driven),
       ``dv/unit/lsu`` (both views checked against the store queue),
       top-level ``red_store_pairs`` (900 of 1,200 store pairs retire in the
       cycle after another, as many as before the change) and
       ``diverge_store_pairs`` (thread 1's second store of a pair diverges
       once, is reported in slot 0 as a store divergence and replays), the
       reorder-buffer checker's ``a_store_outcome_named``,
       ``a_store_divergence_named`` and ``a_store_outcome_once`` in every
       run, ``make red-ipc`` (80.4%, 71.2%, 71.1% and 84.2% of single-thread
       IPC, as before the change) and ``make pnr-units PNR_UNITS=rob``
       (setup met at WC with 94.3 ps to spare, where the path from
       ``store_view_i`` to ``err_o`` missed by 43.7 ps).
   * - FE-2
     - A refetch and an interrupt each missed, then a recovery came. If every
       first request after a flush took from one pool sized from recoveries,
       the recovery's restart would wait past 24 cycles.
     - Medium
     - Slot 4 takes the first request after any thread or recovery flush,
       and slot 5 only a recovery's first request while slot 4 is
       outstanding, so thread flushes never hold a recovery's restart back.
       The request register loads a restart ahead of every other request.
     - Top-level ``recover_flush_miss`` and ``recover_flush_miss_red``
       (recoveries raised while the first request after an interrupt, and
       after a refetch, waits for its answer, both kinds and both at once
       required, the bound held for every restart by the restart monitor),
       ``recover_restart_ids`` and ``recover_restart_busy``, the fetch
       model's check that the recovery slot is sent only while the restart
       slot is outstanding, the fetch checker's ``a_restart_slot`` assertion,
       the ``replay_restart`` proof (every restart within 6 cycles of the
       broadcast, 9 after a trap of the other thread), and the
       ``dv/unit/fetch`` case ``recovery behind refetch and interrupt
       restarts`` (a refetch restart missing in slot 4 and an interrupt
       restart missing in a sequential slot, then a recovery whose restart
       takes slot 5 within the restart time, in both threads and both modes).
   * - FE-3
     - In redundant mode both copies resolve every branch with the same
       history, so each two-bit counter moved twice per outcome, and the BTB
       update queue took double traffic.
     - Medium
     - In redundant mode the predictor trains from thread 0 alone, and
       thread 1's predecode corrections write no BTB entry. Thread 1's
       mispredicts still redirect its own fetch.
     - The fetch checker's ``a_redundant_train_t0`` and
       ``a_redundant_fix_t0`` assertions in every redundant top-level run,
       ``make red-ipc``, and the ``dv/unit/fetch`` case ``redundant
       training`` (thread 1's taken branches and its predecode-corrected
       ``jal`` never enter the BTB, and a counter that thread 0 trained is
       unchanged after thread 1 resolved its branch the other way). The
       top-level ``+FETCH_STREAM`` runs (``imiss_red_sort``,
       ``imiss_red_random``, ``recover_fetch_full_red``,
       ``recover_flush_miss_red``) check that each copy still retires from
       its own fetch.
   * - FE-4
     - A miss with three hits waiting behind it would write 16 instructions
       into the fetch queue in one cycle, with predecode and compaction on
       a path from the port.
     - Medium
     - The slots deliver one block per cycle in request order, and a
       predecode redirect acts when its block is delivered.
     - The fetch checker's ``a_in_order`` assertion in every top-level run,
       whose fetch model returns hits ahead of older misses, the
       ``dv/unit/fetch`` cases ``miss with three hits behind`` (the hits
       follow the miss into the queue one block a cycle) and ``predecode
       redirect behind a miss``, and ``make pnr-units PNR_UNITS=fetch``,
       which passes. The top-level ``imiss_sort_crc``,
       ``imiss_matmul_listwalk``, ``imiss_red_sort`` and ``imiss_red_random``
       make a fifth of all fetches miss, and ``recover_fetch_full`` and
       ``recover_fetch_full_red`` raise recoveries while every sequential
       slot of a thread is outstanding.
   * - FE-5
     - After the first request from a redirect PC, the second block waited
       for its own prediction, about three cycles more than the previous
       front end.
     - Low
     - The request stage sends the next sequential block as a guess in the
       cycle after the redirect request, and kills it when the redirect
       block's prediction exits taken. The specification states the penalty.
     - ``make throughput-loss`` refill rows, ``make ipc``, and the
       ``dv/unit/fetch`` case ``refill after a redirect`` (the redirect
       block on the port in the cycle after the kill, the guess in the next,
       the redirect block queued 4 cycles after the kill, and a guess killed
       with its target on the port 6 cycles after the kill when the redirect
       block exits taken).
   * - PR-1
     - The interrupt hold was written as lasting while the access waits for
       its response. Between the response and the access's retirement an
       interrupt would then trap at the complete access, and a device load
       or SC would be sent a second time after ``mret``.
     - High
     - The hold lasts from the performing cycle until the access retires
       (``performed_pending`` is cleared by the retirement), and the
       interface and the specification now say so.
     - ``irq_device``, ``irq_device_store``, ``irq_device_amo`` and
       ``irq_device_sc`` in both modes, whose access monitor fails an
       interrupt between the request and the retirement.
   * - PR-2
     - Device loads L1 and L2 in a row, each answered after 30 cycles. The
       interrupt that appears in ``mip`` as L1 is performed could be taken
       only in the one cycle after L1 retires, before the load/store unit
       performs L2. A branch kill of either copy in that cycle closed the
       window, so the interrupt waited for L2 as well, and for every later
       access whose window closed the same way (156 cycles behind five
       loads).
     - Medium
     - Fixed. An access that retires while its thread has an interrupt to
       take retires alone and owes the interrupt to the next cycle, in which
       it is taken at the next PC without a read of the head. The next access
       stays hidden from the load/store unit until then.
     - ``irq_device_run`` and its ``_store``, ``_steer`` and ``_red``
       variants on seeds 2, 6 and 16, four of which failed before the fix,
       and the reorder buffer unit testbench (two device loads in a row).
   * - PR-3
     - The interrupt hold named AMOs, SCs and device accesses, but a paired
       LR is performed too, and a trap decided in its performing cycle would
       have removed a pair whose response still writes both copies.
     - High
     - The hold covers every access that sets ``performed_pending``, the
       paired LR included, and the documents name it.
     - ``irq_device_sc_red`` (LR and SC of a pair under the interrupt sweep)
       and the reorder-buffer checker's ``a_irq_performing`` in every
       top-level run.
   * - PR-4
     - Copies that agree on PC and word differ in whether a load is a device
       access, because an upset changed one copy's address register. The
       device copy waits for its other copy, the ordinary copy completes, and
       the pair waits until the watchdog, or for ever with ``WATCHDOG`` at 0.
     - High
     - The load/store unit reports from a flop which copy waits at its head
       as a pair operation. A head pair that agrees on PC and word, is
       complete in one copy and waits as a pair operation in the other is a
       divergence.
     - The ``addr_device_*`` runs, which flip one copy's base address of a
       device load or store, and the reorder-buffer checker's
       ``a_head_pair_waits_alone``.
   * - PR-5
     - An upset of the PC of one copy's kept entry, after a recovery kept a
       performed pair, would be reported as a divergence before the rebuild,
       start no recovery, and leave the kept pair unretired for ever.
     - Medium
     - A kept pair is not compared again, because the comparator found its
       words equal and the load/store unit compared its operands before it
       was sent (PF-2), and it retires from its protected copies.
     - The reorder-buffer checker's ``a_kept_pair_not_compared`` in every
       top-level run, and ``upset_kept_amo_red``. The upset was not
       reproduced as a hang on the tree before the change.
   * - PF-1
     - One copy of a device store pair is fetched with another offset. The
       comparator reports the head pair's words, and the load/store unit's
       own compare of the same pair falls in the cycle of the recovery
       broadcast. Its fault flag, set with priority over the flush, outlives
       the flush, and the replayed pair is never sent.
     - High
     - A flush that removes a copy (either thread's ``kill_all``, or a
       configuration change) wins over the pair checks of its cycle. They
       set no fault flag, raise no report and fail no SC.
     - ``patch_block_offset_<seed>`` and ``patch_block_data_<seed>``,
       ``patch_device_store_offset_t0`` and ``patch_device_load_offset_t0``,
       which hung on the tree before the fix, the load/store unit testbench's
       cases of a pair check in the cycle of a flush, and the checker's
       ``a_pair_fault_flushed`` and ``a_pair_report_flushed``.
   * - PF-2
     - The copies of a device load differ only in ``rd``. The load/store
       unit compares address, size, strobes, data and operation, finds the
       pair equal and sends it before the comparator reports the words. The
       recovery keeps the performed pair, which retires unequal, and two more
       replays end in a fatal stop.
     - High
     - The load/store unit sends a pair operation only while the reorder
       buffer's flag ``head_words_agree`` shows that the comparator has found
       the head pair equal on PC and word.
     - ``patch_device_load_dest_t0`` and ``_t1`` and
       ``patch_device_load_rd_t0`` and ``_t1``, which ended fatal on the tree
       before the fix, and the load/store unit and reorder buffer testbench
       cases of the flag.
   * - SW-1
     - The stop step of a mode switch left only when no access was performed
       in the same cycle. That cycle's port choice of the load/store unit
       went through the sequencer's drain decision and the retirement stop
       into the reorder buffer's thread choice and its group register. With
       its wires counted in full, the whole core missed the clock by 626 ps
       on that path, and synthesis aimed below the clock everywhere.
     - Medium
     - The sequencer drives ``access_stop`` from its state register in the
       stop, flush and drain steps. The data port's register then takes no
       AMO, SC, device access or pair operation, and the stop step waits only
       for accesses performed before it. Held accesses are removed by the
       drain flush and run after the resume.
     - ``make synth`` (the path is gone), the redundancy and load/store unit
       testbench cases of the stop, the checker's ``a_no_access_in_stop``,
       ``a_drain_none_performed`` and ``a_drain_accesses_held``, and the
       ``switch_access_*`` runs with the data port monitor of the switch.
   * - SW-2
     - A device load performed before the stop gets its response during the
       stop. If the step left once no access waited for its response, the
       drain flush could remove the load before it retires, and the load
       would read the device again after the resume.
     - High
     - The step leaves only when no performed access of either thread is
       left unretired. ``performed_pending`` clears at the access's
       retirement or at the flush of its trap, so an access fault never
       keeps the step waiting.
     - ``a_drain_none_performed``, the redundancy testbench's waiting
       states, and the ``switch_access_device_*`` runs, which count every
       device load.
   * - SW-3
     - A hold that masked the port itself would withdraw a request already
       offered, which must stay until it is accepted, and one applied a
       cycle late would let an access be performed in the first stop cycle
       unseen by the step.
     - High
     - The stop gates the load of the port register in the same cycle,
       from the first stop cycle. A request already in the register stays
       offered until it is accepted.
     - The load/store unit testbench's cases of a held access and
       ``a_no_access_in_stop``.
   * - SW-4
     - A fatal error reported during the stop sends the sequencer to its
       recovery wait, which lifts the hold. A head access loaded in the
       cycle of the fatal decision would be offered after
       ``fault_fatal_o`` rises.
     - Medium
     - None needed. The sequencer sees the recovery from the decision
       cycle on and lifts the hold in the cycle of the broadcast, whose
       flush keeps every request of that cycle out of the port register.
     - Covered by reasoning only. No test aims at a fatal report during a
       stop with a held access.
   * - SW-5
     - In split mode the held thread cannot retire while the other thread's
       performed accesses are answered, so a slow device could make the
       retirement watchdog start a false recovery during the stop.
     - Medium
     - The watchdog keeps its count through the stop, flush and drain
       steps.
     - The redundancy testbench's watchdog case in a switch.
