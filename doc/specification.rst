Specification
=============

Boyle-SMT is a two-thread out-of-order RV64IMA_Zicsr_Zifencei core with M and
U modes. It runs in one of two modes, chosen at run time. In split mode the
threads are two independent harts. In redundant mode both threads run one
program as a pair of copies, each copy with its own mappings and physical
registers, and a commit comparator lets an instruction retire only when both
copies agree on it. A divergence flushes both threads and replays from the last
agreed architectural state.

The ports and registers are specified in :doc:`interface`. The timing of the
buses between units is specified in :doc:`units`.

Units
-----

================================  ============================  =============================================
Unit                              Module                        Content
================================  ============================  =============================================
Fetch                             ``bsm_fetch``                 Per-thread PC, ICOUNT fetch choice, 512-entry
                                                                BTB, gshare with 12-bit history per thread
                                                                over 4,096 counters, 8-entry return stack per
                                                                thread, fetch target queue of 32 blocks and
                                                                fetch queue of 32 instructions per thread,
                                                                request register, predecode
Decode                            ``bsm_decode``                Three instructions per cycle, illegal
                                                                instruction detection
Thread select and dispersal       ``bsm_thread_select``         Dispatch thread choice, resource checks
                                                                against the shares, steering to the queues
Rename                            ``bsm_rename``                Duplicated SECDED map tables, free lists with
                                                                parity, six checkpoints per thread, rebuild
                                                                engine, ready table
Reorder buffer and commit         ``bsm_rob``                   96 entries in per-thread partitions, three
                                                                retirements per cycle, precise traps
Issue queues                      ``bsm_issue_queue``           Queues A, B and M of 16 entries, single-cycle
                                                                wakeup and select, payload parity
Register file and bypass          ``bsm_regfile``,              128 x 64 bits, eight read and four write
                                  ``bsm_bypass``                ports, bypass of the four results
Integer execution                 ``bsm_alu``, ``bsm_muldiv``   Two ALUs with branch resolution, a pipelined
                                                                multiplier and a radix-2 divider
Load/store unit                   ``bsm_lsu``                   24-entry load queue, 16-entry store queue,
                                                                forwarding, ordering checks, eight
                                                                outstanding requests
CSR, privilege and trap           ``bsm_csr``                   One M/U context per thread
Redundancy controller             ``bsm_redundancy``,           Flush arbitration, replay sequencer,
                                  ``bsm_apb_regs``              watchdog, fault reporting, APB registers
================================  ============================  =============================================

Clock and pipeline
------------------

The core runs on one clock at 425 MHz. The stages, their suffixes and the
work in each are listed in :doc:`units`. A dependent ALU operation issues in
the cycle after its producer, because the producer's select broadcasts its tag
in the same cycle. Multiply results wake their consumers at their fixed
latency. A load sends its request from a register in the cycle after its
address stage, searches the store queue in parallel and wakes its consumers
speculatively so that they meet the data of a hit, which gives a load-to-use
distance of five cycles between the two selects. Divides wake their consumers when the quotient is known.

Front end
---------

The front end is decoupled. The predictor runs ahead of fetch and writes
each fetch block that it predicts into its thread's fetch target queue. A
request stage sends the blocks of that queue to the fetch port, and the
responses enter the fetch queue in request order.

=========  ========  ==============================================================
Stage      Suffix    Work
=========  ========  ==============================================================
Predict 1  ``_f1``   Predictor thread choice, BTB and counter RAM read
Predict 2  ``_f2``   Prediction, next predicted PC, target-queue write
Request    ``_rq``   Request thread choice and slot choice, request register load
Port       \-        Request on the port from the register, response
Deliver    \-        Oldest arrived block of a thread chosen and predecoded
Fetch 3    ``_f3``   Prediction check, fetch-queue write, predecode redirect
=========  ========  ==============================================================

Predictor
~~~~~~~~~

The predictor (BTB, gshare and the return stacks) serves one thread per
cycle. It chooses among the threads that run, are not stopped and have a
free target-queue entry, counting the block in ``_f2``. A thread whose
redirect block still waits for its prediction goes first. Otherwise the
thread that is not in ``_f2`` is preferred, then the smaller ICOUNT count.
Ties alternate: only the choices that a tie decides count, the first after
reset goes to thread 0, and each later one to the thread that the previous
tie passed over. A read of the thread in ``_f2`` assumes the sequential
block and is dropped when ``_f2`` predicts a taken transfer.

The fetch target queue holds ``FTQ_DEPTH`` blocks per thread (32, or 8 in
the small builds). An entry holds the block's start PC, its predicted exit
slot, kind and target, the global history, the counter row read for the
prediction, the return-stack pointer and top, and the BTB ways. An entry is
written in ``_f2`` and freed when the last instruction of its block retires,
so the predictor runs up to ``FTQ_DEPTH`` blocks ahead of retirement.

The BTB and counter RAMs are not reset. After reset they are cleared one
BTB set per cycle, and the predictor makes no read until the BTB is done,
which takes ``BTB_SETS`` cycles (256, or 16 in the small builds). The
request stage sends each thread's boot request and its guess at once, and
their responses wait in their slots until the predictions join them. The
first block therefore enters ``_f3`` no earlier than ``BTB_SETS`` cycles
after the first fetch request is on the port, and the blocks behind it
follow at the usual rate.

In redundant mode the predictor trains from thread 0 alone. Thread 1's
resolutions and predecode corrections write no counter and no BTB entry,
because both copies resolve the same branch with the same history. Thread
1's mispredicts still redirect its own fetch.

Requests
~~~~~~~~

The request register drives the fetch port. When it is empty, or its
request is accepted in the cycle, the request stage loads one request. A
restart request, the first request after a thread flush or recovery flush,
goes ahead of every other request of either thread. Among the remaining
threads with a request to send, the smaller ICOUNT count wins, and ties
alternate as in the predictor, counting only the requests that a tie
decided. A thread's next request is, in this order:

1. its redirect block, loaded from the redirect PC directly,
2. the guessed block that follows the redirect block, in the cycle after it,
3. its oldest target-queue block that has not been requested.

A thread sends a request only if it has a free slot and the room rule
holds. Each thread has four sequential slots (0 to 3) and two restart
identifiers (4 and 5), as the interface chapter states. The room rule
counts every block that can still write the thread's fetch queue: the
request register, each outstanding request that is not killed, each slot
that holds a response and the ``_f3`` register. Each such block counts the
instructions from its start slot to its predicted exit, or to the end of
the block while its prediction is not known. A request is loaded only if
the fetch queue's free entries, less those counts, leave room for a whole
block (four instructions). Predecode can only shorten a block, so every
response has a place, and the core accepts every response.

A response that arrives before an older request of its thread waits in its
slot's data register. The slots of a thread deliver one block per cycle to
``_f3`` in request order, alternating between the threads when both have a
block ready, and a block is ready only when its response and its
prediction have both arrived. ``FQ_DEPTH`` is 32 instructions per thread (8
in the small builds), so a thread whose queue is full when a miss comes
still has up to 28 instructions for the back end while the miss is served.

Redirects
~~~~~~~~~

=====================  ==========================  ================================
Redirect               Target queue                Fetch queue
=====================  ==========================  ================================
Branch kill            Blocks younger than the     Emptied
                       branch's block removed
Thread flush,          Emptied                     Emptied
recovery flush
Predecode redirect     Blocks younger than the     Kept, block written up to the
                       redirecting block removed   corrected transfer
=====================  ==========================  ================================

Every redirect kills the thread's outstanding requests and the request in
the register if it belongs to the thread. A killed request keeps its slot
until its response arrives, and the response is discarded by its
identifier. The predictor is steered to the redirect PC, and the history and
return stack are restored as described in :doc:`units`.

The first request after a redirect does not wait for its prediction. For a
flush, the request stage loads it from the broadcast target in the cycle of
the broadcast. For a predecode redirect, which is decided late in ``_f3``, it
loads it from a register one cycle later. The predictor leaves the thread
alone until that request is loaded and predicts the block from the next
cycle on, and the prediction joins the request's slot when it is made. In the cycle after the redirect request, the request stage
sends the next sequential block on its own, as a guess. When the prediction
of the redirect block exits taken, the guessed request is killed and the
predicted target is fetched from the target queue. If the predictor writes
the guessed block into the target queue before the request stage could
load the guess, the guess is given up and the block is requested from the
queue.

A predecode redirect acts only when its block is delivered to ``_f3``, so
it never kills an older request that is still outstanding.

Mispredict penalty
~~~~~~~~~~~~~~~~~~

A branch that mispredicts in ``_ex`` in cycle n is resolved in ``_wb`` in
n+1, and its kill is broadcast in n+2. The redirect request is on the port in
n+3. With a hit (one cycle), the block is delivered in n+4, written in ``_f3``
in n+5, and its first instruction is in ``_de`` in n+6 and in ``_ex`` in
n+12 at the earliest. The mispredict penalty is therefore 11 cycles between
the branch's ``_ex`` and that of the first correct-path instruction.

The redirect block is predicted in ``_f1`` in n+3, in time for its
delivery. When the BTB update queue asks for a cycle without a read in n+3
(see :doc:`units`), the prediction, the delivery and the first ``_ex`` each
move one cycle later for every such cycle. The guessed block follows one
cycle behind the redirect block. When the redirect block exits taken, its
target is predicted in ``_f1`` in n+5, written to the target queue in n+6,
requested in n+7 and on the port in n+8, four cycles after the guess would
have been. The request register adds no cycle to the penalty of the
previous front end, in which the request left ``_f1`` directly.

Threads and their shares
------------------------

The reorder buffer, the load queue and the store queue are split into
per-thread circular partitions. Physical registers are split by quota through
the free lists, and a thread's 31 architectural registers are part of its
quota. Issue-queue entries are a shared pool with a per-thread cap. Shares are
set only when the pipeline is drained, at reset and at a mode switch.

===========================  =========  =======  ==========  ===========  ===============
Configuration                Registers  ROB      Load queue  Store queue  Issue-queue cap
===========================  =========  =======  ==========  ===========  ===============
Split, both threads (reset)  64 / 64    48 / 48  12 / 12     8 / 8        12 / 12 of 16
Split, thread 1 parked       128 / 0    96 / 0   24 / 0      16 / 0       16 / 0
Redundant                    64 / 64    48 / 48  12 / 12     8 / 8        8 / 8
===========================  =========  =======  ==========  ===========  ===============

No physical register is ever mapped by both threads. Fetch chooses the
runnable thread with fewer micro-ops in decode, rename and the issue queues,
and alternates on a tie. Decode and dispatch serve one thread per cycle,
round-robin among threads that have instructions and room.

Rename protection
-----------------

Each thread has a speculative and a committed map of 31 entries, each held as
copy A and copy B, and every entry is stored as a SECDED codeword (Hamming over
the seven register bits plus an overall parity bit). A lookup reads both
copies, corrects each, and compares the results.

=========================================  ==================================================
Lookup outcome                             Action
=========================================  ==================================================
Both decode and agree                      The value is used. A corrected entry is written
                                           back to both copies in the next free write slot
                                           and counted. The write-back is cancelled if
                                           rename, a checkpoint restore or a flush writes
                                           the entry first.
One copy uncorrectable, the other decodes  The decodable copy is used, written back and
                                           counted.
Both uncorrectable, or both decode to      Speculative map: the micro-op is held and a
different values                           recovery flush follows. Committed map: fatal.
=========================================  ==================================================

Each thread's free list is a FIFO of register numbers with a parity bit per
entry. Rename pops at the speculative read pointer. Retirement advances a
committed read pointer and pushes the freed previous mapping at the tail. The
pointers and their checkpoint copies carry parity. An allocated bit per
physical register is set at every pop and cleared at every free, and a pop of
an allocated register or a free of an unallocated one is an error. A
micro-op that got a bad register is held at dispatch, so it never writes.

A conditional branch or ``jalr`` takes one of six checkpoints of its thread.
The checkpoint holds both copies of the speculative map and the free-list read
pointer. The global history and the return-stack pointer and top of the branch
are held in the fetch target queue entry of its fetch block, which is the
fetch-side half of the checkpoint. A correct branch releases its checkpoint. A
mispredict kills every younger micro-op of its thread and restores the
checkpoint.

The corrected entry is written back with the map write of its group in
``_rn2``. A flush broadcast of the thread in that cycle kills the group with
its write-backs, and a restore replaces the whole speculative map from the
checkpoint or the committed map, so a write-back found on the wrong path never
lands on a restored map.

The rebuild engine recomputes both free lists from the two committed maps and
the shares of the current configuration, scrubs both copies of every
committed entry, loads the speculative maps from them and clears every
checkpoint. It runs after reset, after every recovery flush once no kept
access is left at a head, and in every mode switch, and rename waits until it
is done.

Rebuild at a mode switch
~~~~~~~~~~~~~~~~~~~~~~~~

A mode switch (``mode_switch``) starts the rebuild under the new configuration,
which takes effect in the same cycle. A running thread keeps its committed
mappings. A parked thread has no architectural state: its registers are not
scrubbed and the walk hands them to thread 0's free list. When thread 1 runs
again without mappings of its own, the walk gives it 31 registers that
thread 0 does not map.

After the walk, thread 1's registers take their start values through
``bsm_rf_copy``.

================  =============================================================
``t1_init``       Thread 1's registers after the rebuild
================  =============================================================
``T1_COPY``       Each takes the value of thread 0's register for the same
                  architectural register
``T1_RESET``      Zero
``T1_PARK``       None, thread 1 is parked and its registers belong to thread 0
``T1_KEEP``       Unchanged
================  =============================================================

For ``T1_COPY`` and ``T1_RESET``, rename sends the copies from flops on
``rf_copy``, four per cycle in order of architectural register (``x1`` to
``x4`` first), with ``src`` taken from thread 0's committed map and ``dst``
from thread 1's. ``zero`` is set for ``T1_RESET``. ``busy_o`` stays high until
the register file has written the last copy. A recovery flush during the
copies restarts the rebuild, and every copy is sent again after the walk. A
committed entry that is uncorrectable or whose copies disagree when the copies
are read is fatal, and its copy is not sent. Every physical register stays
owned by exactly one thread or free throughout, which the rename checker
asserts for every configuration, with each thread holding exactly its share.

Retirement
----------

In split mode up to three instructions of one thread retire per cycle,
round-robin between the threads that can retire, and at most one of them is a
store. The compare stage reads the oldest entries at a look-ahead pointer
when it expects the group in the retire stage to retire in full, and reads
again with one bubble when fewer retired or when it expected none to retire
and some did. The expectation is formed from registered state and from the
retire stage's inputs of the cycle before, so a change of those inputs can
cost one bubble but never a wrong retirement. Each thread keeps its
architectural PC, and a retiring instruction whose PC is not the expected next
PC is an error. Every entry carries parity over all its fields, checked
before it has any effect.

The entries are held in three banks by index modulo three. Every partition
in the table of shares starts and ends on a multiple of three, so slot ``k``
of a thread's group always lies in bank (head + ``k``) mod 3 and each slot
reads one bank of 32 entries. Dispatch steers slot ``k`` to bank (tail +
``k``) mod 3 by the tail's bank, which is kept in flops beside the tail. A
build whose partitions are not multiples of three, such as the small build of
the proofs, keeps a single bank.

Exceptions and interrupts are taken at the head. An instruction that traps
does not retire. Interrupts are taken only at a retirement boundary, with
external before software before timer, and never from the cycle in which an
AMO, SC or device access of the thread (or an LR of a redundant pair) is
performed until the access retires. An interrupt that becomes pending in the
performing cycle is therefore taken after the access has retired.

CSR instructions, AMOs, LR, SC, ``fence``, ``fence.i``, ``ecall``,
``ebreak``, ``mret``, ``wfi`` and every device-region access execute only at
the head of their partition. A memory operation among them also waits until
every committed store of its thread has been accepted by the data port. An
AMO, SC or device access is performed when its request enters the data
port's register, one cycle or more before it is accepted, and from then on
it cannot be flushed. A recovery flush decided in that cycle or later keeps it
at its head. It completes and retires with its response, so nothing younger of
its thread retires before it and an error response gives a precise access
fault. ``fence``, ``fence.i``, CSR instructions, AMOs, LR, SC and ``mret``
retire with a thread flush that refetches the next instruction, except an
access that a recovery kept.

Such an instruction is a retirement boundary. An interrupt that is pending and
enabled when it retires is taken in place of the refetch, with ``mepc`` at the
next PC (the address that ``mret`` returns to), so its latency does not include
a second fetch. At ``fence`` and ``fence.i`` the interrupt is taken in the
cycle of the retirement. After a CSR instruction, an AMO, LR, SC or ``mret``
the decision is left to the next cycle in which the thread may retire, when
the CSR write or the enable restored by ``mret`` is in effect and the access
no longer counts as outstanding. It is left there whenever ``mip`` and ``mie``
hold an interrupt, even one that ``mstatus.MIE`` still masks. A device load or
store, which retires without a refetch, leaves the decision to the next cycle
in the same way when an interrupt is pending and enabled at its retirement,
and then retires alone. If the interrupt is then not pending and enabled, a
refetch of the next instruction is made instead. Until then the reorder
buffer reports the retired instruction as its head and keeps its entry out of
the free count, so nothing younger starts and a group already in flight still
fits. A thread that holds no instruction, as while the fetch of a refetch
misses, takes a pending and enabled interrupt at its architectural PC. In
redundant mode the pair takes the interrupt at the same instruction, and an
empty pair only when both copies are empty.

No interrupt is taken for a thread in a cycle in which a flush broadcast
writes its architectural PC, and none for a pair when a broadcast writes the
PC of either copy. This covers the resume of a mode switch, a recovery
restart and every thread flush. The interrupt is taken in the next cycle, at
the PC that the broadcast wrote.

Privilege and CSRs
------------------

Each thread has one M/U context. The CSRs and the values that software can
see are listed below. Every CSR not listed, ``time`` included, is illegal, as
is an access from U mode to an M-mode CSR and a write to a read-only CSR.

==================================  =============================================================
CSR                                 Content
==================================  =============================================================
``mstatus``                         MIE, MPIE, MPP, MPRV (bit 17) and TW (bit 21) are writable.
                                    An MPP write of 01 or 10 gives 00. UXL reads 2 and every
                                    other field reads 0.
``misa``                            RV64 with I, M, A and U. Writes are ignored.
``mie``, ``mip``                    MEIE, MTIE and MSIE (mask 0x888). ``mip`` shows the
                                    synchronized interrupt wires and ignores writes.
``mtvec``                           Direct or vectored. Bit 1 reads 0. Vectored interrupts go to
                                    base + 4 x cause.
``mepc``                            Bits 1:0 read 0.
``mcause``, ``mtval``,              As the privileged architecture defines them.
``mscratch``
``mhartid``                         Thread number in split mode, 0 for both copies in redundant
                                    mode.
``mvendorid``, ``marchid``,         0.
``mimpid``, ``mconfigptr``
``menvcfg``                         FIOM (bit 0) is writable and has no effect. Every other bit
                                    reads 0 and ignores writes.
``mcycle``, ``minstret``            Writable. A write to ``minstret`` replaces the increment of
                                    that instruction.
``mhpmcounter3`` to                 Read 0. Writes are legal and ignored.
``mhpmcounter31``, ``mhpmevent3``
to ``mhpmevent31``
``mcounteren``, ``mcountinhibit``   CY and IR only. ``mcountinhibit.IR`` is sampled before the
                                    instruction.
``cycle``, ``instret``              Readable in U mode when ``mcounteren`` allows.
``hpmcounter3`` to                  Read 0 in M mode. Illegal in U mode, because their
``hpmcounter31``                    ``mcounteren`` bits read 0.
==================================  =============================================================

The addresses are those of the privileged architecture: ``menvcfg`` is
0x30A, ``mhpmevent3`` to ``mhpmevent31`` are 0x323 to 0x33F, ``mhpmcounter3``
to ``mhpmcounter31`` are 0xB03 to 0xB1F and ``hpmcounter3`` to
``hpmcounter31`` are 0xC03 to 0xC1F.

``mtval`` holds the instruction word for an illegal instruction, the PC for
``ebreak``, 0 for ``ecall`` and interrupts, the address for a misaligned or
faulting access, and the target for a misaligned jump.

``mret`` in U mode is an illegal instruction. An ``mret`` that returns to U
mode (MPP is 00) also clears MPRV. MPRV has no other effect, because the
core has no address translation and no memory protection, so the outcome of
a data access does not depend on its privilege. FIOM has no effect because
every ``fence`` already orders device accesses as it orders memory accesses.

``wfi`` in M mode waits until an interrupt is pending in ``mip`` and enabled
in ``mie``, whatever ``mstatus.MIE`` and TW hold, and then retires. In U mode
``wfi`` is an illegal instruction when TW is 1. When TW is 0 it executes
exactly as in M mode. An interrupt that wakes it is then taken, because
interrupts are always globally enabled in U mode, and ``mepc`` holds the
address after the ``wfi``.

In redundant mode both contexts take thread 0's synchronized interrupt lines
into ``mip``, and ``mhartid`` reads 0 in both. A CSR instruction is a pair
operation. The first copy's access to reach the CSR unit is recorded with its
address, operation, operand and write flag, together with the value and the
illegal flag that it read. The second copy's access may arrive any number of
cycles later. It is compared with the record and returns the recorded value
and flag, and its context builds its pending write on the recorded value. The
two contexts therefore write the same value when the pair retires, each at its
own copy's retirement, and a counter read by a pair is read once. A recovery
flush, a thread flush of either copy or a mode switch drops the record, and
the next access then counts as a first copy. A second copy that differs raises
``ERR_DIVERGENCE`` for thread 0 one cycle later, with this syndrome:

=====  ==========================================
Bits   Content
=====  ==========================================
11:0   CSR address of the first copy
12     Address differs
13     Operation differs
14     Operand differs
15     Write flag differs
=====  ==========================================

Copies whose instruction words differ (another CSR address, operation, source
register or immediate) are reported first by the comparator (see Redundant
mode), and the recovery flush normally drops the record before the second
copy arrives. Where the words agree, the address, operation and write flag
agree too, so this report shows a source register whose value differs
(bit 14).

The CSR unit reports a pair whose words differ as well when the first copy
issued before the second copy was dispatched and the second copy issues in
the cycle after its dispatch. The comparator reports the pair two cycles
after that dispatch, and the second copy reaches the unit in the next cycle,
in which the recovery is decided, one cycle before the flush. The unit's
report then comes two cycles after the comparator's. The recovery is started
once, by the comparator's report, but ``ERR_SYNDROME`` keeps the later report
and shows this syndrome.

A mode switch sets context 1 in the cycle in which the new configuration takes
effect. Context 0 is never changed.

================  =============================================================
``t1_init``       Context 1
================  =============================================================
``T1_COPY``       Takes every register of context 0 and its privilege. Its
                  ``mcycle`` takes the value that context 0's counter reaches
                  at the same edge, so the two counters stay equal.
``T1_RESET``      Reset values, in M mode
``T1_PARK``       Kept. While thread 1 is parked its ``mcycle`` stops and its
                  interrupt lines read 0. Thread 1 starts again only through
                  ``T1_RESET``, so the kept values are never read.
``T1_KEEP``       Unchanged
================  =============================================================

A pending CSR write of context 1 is dropped by ``T1_COPY`` and ``T1_RESET``.

Redundant mode
--------------

In redundant mode both partitions start aligned after every drain and flush,
and the correct path fills both in the same order, so entry ``i`` of one
partition pairs with entry ``i`` of the other. Each cycle the comparator takes
up to three leading pairs that are complete and agree on PC, next PC,
destination register and value, exception cause and value, and, for stores,
address, size and data from both store queues. A complete pair that disagrees
is a divergence. Comparing the next PC makes a control transfer retire only
when both copies agree on its outcome.

An ordering-violation mark is handled in each copy before comparison by a
thread flush of that copy. Pair operations (CSR instructions, AMOs, LR, SC
and device accesses) wait in their unit until the other copy arrives, are
compared, performed once and written to both copies. Counters read by a pair
are sampled once. In the data path only thread 0's copy of a store is sent,
after the comparator agreed. At release, thread 0's entry is compared again
with thread 1's retained copy, and a mismatch blocks the store and stops the
core with a fatal fault.

The comparator is part of the reorder buffer. In the compare stage (``_cm1``)
both partitions are read at the same offsets from their heads, and each slot of
one copy is compared with the same slot of the other in parallel with the
parity check. The outcome is registered per slot. In the same stage the
comparator compares the store views of the two copies. Each store queue shows
its thread's two oldest stores not yet retired, each with its reorder-buffer
and store-queue index, and the first view of one copy is compared with the
first of the other, the second with the second. Each store outcome is
registered with the indices of the four entries that it names. The retire
stage (``_cm2``) combines the slot flags with the store outcome that names
both copies' entries of the slot, and with no other. A slot is compared only
when both copies are complete, carry no refetch mark and pass their parity
check. The head pair is also compared on its instruction group as soon as both
copies hold a valid head entry that carries no refetch mark and passes its
parity check, whether or not either copy is complete. The fields fall into the
groups below, which the divergence syndrome names.

=================  ==============================================================
Field group        Fields compared
=================  ==============================================================
Instruction        PC and instruction word
Next PC            Next PC, as branch resolution left it
Destination        ``rd_used``, ``rd`` and the value. The value is compared only
                   when the instruction writes a register other than ``x0`` or
                   has an exception, where it is the trap value.
Exception          Exception valid and, when valid, the cause
Store              Address, size and data of the slot's store in both copies,
                   from the store views of the cycle before ``_cm2``, for a
                   store without an exception
=================  ==============================================================

Both copies retire a pair group in the same cycle with the same count, up to
three pairs with at most one store pair, and ``retire_o[0][j]`` and
``retire_o[1][j]`` are the two copies of one instruction. Both copies' commit
traces are valid for every retired pair. A pair that agrees on PC and
instruction word and is complete in one copy only waits for the other copy,
unless the other copy waits as a pair operation, as described below. A
store pair waits until a store outcome names both its entries, and a store
pair that no outcome names is never a divergence. The look-ahead
read and the reread with one bubble work for pairs as in split mode, so three
pairs can retire every cycle, and a store pair that heads the group after a
store pair retires in the next cycle.

Comparing the store views one stage early adds no cycle to the retirement of
a store pair or to the detection of a store divergence. A store's queue entry
takes its address and data two cycles before its completion reaches the
reorder buffer, so its views have been compared by the time its entry is read
in ``_cm1``. The replay bound counts from the divergence report and is
unchanged.

A pair that is complete in both copies and disagrees is a divergence. The
agreeing pairs ahead of it in its group retire, the divergent pair and
everything behind it do not, and the reorder buffer reports ``ERR_DIVERGENCE``
on thread 0 and retires nothing more in either copy until the recovery flush
arrives. The replay therefore restarts at the divergent instruction.

A head pair whose PC or instruction word differs is reported in the same way
while one or both copies are still incomplete, and its syndrome names the
instruction group alone. The report does not wait for the thread choice, so
a copy whose head waits in ``wfi``, behind a ``fence`` or as a pair operation
in the load/store unit cannot hold it back. Such a pair operation would
otherwise never meet its other copy in the unit, because the other copy holds
a different instruction. Only a retirement stop or a flush that is already
requested delays the report.

Copies that agree on PC and word can still differ in whether the access is a
pair operation, for example when an upset changes one copy's address register
after its producer retired, so that one copy reads the device region and the
other ordinary memory. The copy whose access is ordinary completes, or
completes with an exception, while the other copy waits for it in the
load/store unit. A head pair is therefore also a divergence when one copy is
complete and the other copy's head waits in the load/store unit as a pair
operation that is not performed. It is reported in the same way, with no field
group set in its syndrome. The load/store unit tells the reorder buffer on
``pair_wait`` which copies hold a waiting pair operation, and the rule is not
applied while either thread has a performed access pending, because the
response of a performed pair completes copy 0 one cycle before copy 1. A pair
operation whose other copy has not reached the unit yet is not a divergence,
because that copy is incomplete too.

Traps, interrupts, ``mret``, ``wfi``, ``fence``, ``fence.i`` and the refetch
after a CSR instruction or atomic are decided once for the pair, with thread
0's privilege and interrupt cause, and raised for both threads in the same
cycle with the same cause. An interrupt is taken only when both contexts have
it pending, and it is decided once at the head pair. A head pair that is
complete in both copies and agrees is treated as the head of one thread in
split mode. Otherwise neither copy retires, and both trap at the
architectural PC with the same ``mepc``. A pair whose copies differ in
completeness, such as two divides that wait for the one divider, therefore
does not delay the interrupt. A ``wfi`` pair waits until both contexts wake,
and both threads report the wait. A ``fence`` pair waits until both store
queues are drained.

A copy whose oldest entry carries a refetch mark takes a thread flush of its
own to its architectural PC, while the other copy waits. Neither a divergence
nor a pair event follows from it. A load does not retire while an ordering mark
of its thread waits in the load/store unit, or waited there in the cycle in
which the load was read for retirement. In redundant mode a mark of either
thread holds the load pair.

In the load/store unit the pair operations are AMOs, LR, SC and every access
to the device region. Each copy waits in its own load-queue or store-queue
entry, so queue M keeps issuing while the first copy waits, and the copies may
arrive any number of cycles apart and in either order. When both copies are at
the head of their partitions, both store queues are drained and each copy's PC
equals the architectural PC of its thread, the unit compares the address,
size, operation, byte strobes and write data of the two copies. These fields
do not include the destination register, so the comparison is made only once
the comparator has found the head pair equal on PC and instruction word. A
pair that agrees is sent once, as thread 0's access, and its response writes
both destination registers and completes both reorder-buffer entries, one copy
per cycle on the load/store writeback port. A pair that disagrees is not sent,
and ``err_o`` reports ``ERR_DIVERGENCE`` for thread 0 once, until the next
thread, recovery or drain flush. A comparison made in the cycle of such a
flush is dropped without a report, because the flush removes what it compared.
The LR reservation of the pair is thread 0's, and a paired SC that thread 0's
reservation does not cover fails in both copies without a request.

A flush removes the waiting copy of its own thread only. The other copy keeps
waiting, and the pair forms again when the refetched copy arrives. From the
cycle after the request of a pair enters the port register,
``performed_pending`` of both threads is set until the pair retires. No flush
removes either copy or drops the response in that time. A recovery flush keeps
both copies at their heads, and the pair completes and retires after it.

Thread 0's oldest committed store is released only when thread 1's oldest
committed store is also present, the two agree on address, size, byte strobes
and the strobed data, and ``store_release_allow_i[0]`` is high. Thread 1's
copy is freed without a request when thread 0's copy is accepted, and thread 1
never sends a store. If the copies disagree, the store stays in its queue,
nothing behind it is released, and ``err_o`` reports ``ERR_STORE_RELEASE``
once. That fault is fatal.

Flushes, errors and replay
--------------------------

A branch kill removes one thread's micro-ops younger than a checkpoint. A
thread flush removes every unretired micro-op of one thread and restores its
maps and free list by pointer, for exceptions, interrupts and refetches. A
recovery flush removes every unretired micro-op of both threads, drops the
responses of their outstanding loads, runs the rebuild engine and restarts
both threads at their architectural PCs. Committed stores stay, and so does a
performed access (see Recovery during a performed access). A mode switch
adds two thread flushes of its own: the drain flush, which has no redirect, and
the resume, which redirects each running thread and clears its global history
and return stack. Every flush is broadcast from a register in the cycle after
the controller decides it, one channel per thread. Within a channel, fatal
comes first, then a recovery flush, then a drain flush or resume, then a
thread flush, then a branch kill, and the redirect of a flush that lost is
dropped.

==============================================  ================  ===========================
Detected                                        Where             Action
==============================================  ================  ===========================
Correctable map entry                           Rename lookup     Corrected, counted, event
Uncorrectable or disagreeing speculative entry  Rename lookup     Recovery flush
Uncorrectable or disagreeing committed entry    Rebuild, retire   Fatal
Free-list entry or pointer parity, allocated    Pop, free         Recovery flush, micro-op
bit mismatch                                                      held
ROB entry parity, wrong PC at retirement        Retirement        Recovery flush
Issue-queue payload parity                      Every entry, and  Entry blocked, recovery
                                                register read     flush
No retirement for the watchdog limit while the  Redundancy        Recovery flush
thread has work and is not waiting in ``wfi``   controller
Divergence                                      Comparator, CSR   Recovery flush (replay)
                                                unit, LSU
Released store differs from its retained copy   Store release     Fatal
Data or fetch error response                    LSU, fetch        Precise access fault, or an
                                                                  event for a retired store
==============================================  ================  ===========================

The replay sequencer puts the first fetch request of the restart on the fetch
port within 24 cycles of the detection, whether or not an access is performed
at that time. The recovery flush is decided in the cycle after the error
report reaches the controller, two cycles after the detection (three for an
error that rename found). It is broadcast in the next cycle, together with the
``RECOVERY`` or ``REPLAY`` pulse, and the first restart request is valid on the
fetch port one cycle later. Retirement is stopped in the decision cycle and in
the cycle of the broadcast, so that the restart PC includes every retirement.
Error reports that arrive from the recovery flush until the rebuild ends come
from state that the flush removed. They are recorded in the error registers
but start no further recovery.

The sequencer keeps, per thread, the PC of the last recovery that the thread
caused. A recovery at the same PC of the same thread with no retirement of
that thread in between is a failed replay. At the third detection at one
instruction it stops both threads, retires nothing more, latches the fatal
outputs and records the PC and cause. A retirement of the thread, or a thread
flush of it (a trap, ``mret`` or refetch, which also moves its PC), clears
its count. The retirement of an access that the recovery kept does not,
because it comes before the rebuild. The count is kept per thread because in split mode a fault that
repeats on one thread must still end fatal while the other thread retires.
In redundant mode both threads retire together, so the pair behaves as one:
every recovery is charged to thread 0, and a retirement or thread flush of
either copy clears the count. A divergence can be reported by the comparator,
by the CSR unit when the two copies of a CSR access differ, or by the
load/store unit when the two copies of a pair operation differ. All three are
replays.
The watchdog counts, per thread, the cycles in which the thread has work,
retires nothing and is not waiting in ``wfi``, except in the stop, flush and
drain steps of a mode switch, where a held access can keep a thread from
retiring while the other thread's accesses are answered. It keeps its count
through those steps. At the limit a recovery
follows in the next cycle. Its count clears at a retirement, when the thread
has no work and at every recovery. In redundant mode the watchdog counts the
pair on one counter: the pair has work when either copy has, retires when
either copy retires, and waits only when both copies wait in ``wfi``.

Every recovery flush, trap and mode switch, and every thread flush other than
the refetch with which an AMO, LR or SC retires, clears the LR reservation. An
LR/SC sequence that a replay interrupts therefore fails its SC (``rd`` is 1)
and software retries, in both modes. In redundant mode the SC is a pair
operation, so both copies receive the same failure value and the replay does
not diverge again. An SC whose request entered the data port's register
before the recovery broadcast has already been performed. The flush keeps
it, and it retires with the outcome that memory returned, success included.

A mispredict resolved in the cycle in which a divergence is detected is
dropped, because the recovery flush outranks the branch kill in the same
channel. The branch and everything after it are removed, the rebuild clears
every checkpoint, and the branch is resolved again after the replay. A
resolution that arrives in the cycle of the recovery broadcast is ignored.

After a fatal stop the controller holds the release of every committed store
of both threads, so no store reaches the data port once ``fault_fatal_o`` is
high.

Requests that the data port accepted before the stop still get their
responses, and the core accepts each of them as at any other time. From the
cycle in which ``fault_fatal_o`` rises, a response writes no register,
completes no reorder-buffer entry and raises no error report or fault event.
An error response to a store that left before the stop is dropped as well.
This holds for an AMO, SC or device access that a recovery kept, because the
fatal flush keeps nothing and frees its entry. The stop is final, so a
response that it leaves unused is never needed again.

Recovery during a performed access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An AMO, SC or device access whose request has entered the data port's
register, and in redundant mode a paired LR, is performed: it cannot be sent
again and its response must still be written. A recovery flush in that time keeps it. The flush removes
every other micro-op of both threads, while the access stays at the head of
its partition, both copies of a pair included, and the load/store unit keeps
its queue entry and its response. The flush redirects the thread to the
access's next PC and leaves its architectural PC at the access. The decision
takes an access that becomes performed in the decision cycle itself into
account, so no access is performed after the flush has been decided without
being kept. The last cycle in which a request can enter the register and
still be kept is therefore the cycle before the ``RECOVERY`` or ``REPLAY``
pulse, so an AMO, SC or device access that is first offered on the port in
the cycle of the pulse is kept. The broadcast keeps every AMO, SC or device
access that the flush removes out of the register, so none of them is
offered.

The reorder buffer copies the retirement fields of each head entry at the
first clean read of that head into a register per thread, stored as a SECDED
codeword (Hamming over the fields plus an overall parity bit). A head that
is sent is therefore copied already, or at its first clean read after the
send. A kept head retires from its copy, and its own entry
is no longer checked for the copied fields, so an upset of the entry after the
copy cannot reach the committed maps or the free list. In redundant mode the
comparator does not compare a kept pair again, neither early nor once both
copies are complete. The load/store unit compared the pair before sending it,
with both PCs equal to the architectural PC, and the pair retires from its two
copies when its response has completed both entries.

=====================  ==========================================================
Copied field           Use at the retirement of a kept access
=====================  ==========================================================
PC, next PC            PC check, architectural PC, commit trace
Destination            Committed map entry (``rd``, ``rd_used``)
Physical destination   Committed mapping (``prd``)
Freed mapping          Free-list push (``old_prd``)
Queue indices, kind    Load-queue and store-queue release, unit and operation
=====================  ==========================================================

A single flipped bit of the copy is corrected and reported as a corrected map
error when the access retires. An uncorrectable copy, or a kept head that was
never read cleanly, is reported as a committed-map error, which is fatal,
because the access can be neither retired safely nor performed again.

The response is accepted as at any other time. Unless the core has stopped
after a fatal fault, a good response writes the destination and completes the
entry, and the access retires without the refetch with which an AMO, LR or SC
otherwise retires, because the restart has already fetched its next PC. An
error response makes the access trap at itself, and the trap's thread flush
replaces the restart. The replay bound then no longer applies to that thread,
and the other thread's restart keeps the bound of 24 cycles from the
detection. Retirement of the kept access does not free a fetch target queue
entry, because the recovery has already cleared the queue.

The rebuild starts only when no kept access is left at any head, retired or
trapped, so the committed maps that it reads hold the access's destination.
Until then rename keeps the thread's speculative state as the flush found it,
and every register of a removed micro-op stays allocated until the rebuild
returns it. The start is registered, which lets the committed map write of
the last kept retirement land first. Dispatch waits for the rebuild, and the
instructions fetched from the restart wait in the fetch queues. No interrupt
is taken while a kept access waits, because its response is still
outstanding.

Restart identifiers
~~~~~~~~~~~~~~~~~~~

Each thread has two restart identifiers on the fetch port, slots 4 and 5 (see
:doc:`interface`). The first request after a thread flush or a recovery flush
takes slot 4 when it is free. The first request after a recovery takes slot 5
when slot 4 is still outstanding, and only a recovery's request ever takes
slot 5. A first request that finds neither free takes a sequential slot, as
the first request after a branch kill or a predecode redirect does.

A thread flush can follow another within a few cycles, so thread flushes alone
can keep slot 4 outstanding for as long as the fetch memory takes to answer.
Slot 5 therefore has to serve only recoveries, and the pool is sized from
two times:

- A restart identifier is outstanding for at most 24 + 46 = 70 cycles after
  the detection of its recovery: the request is valid within the replay bound
  of 24 cycles, and the fetch memory answers within 46 cycles of acceptance.
- Two recoveries are more than 190 cycles apart at full size, and more than
  142 cycles in the small build of the proofs. A detection is accepted only
  after the rebuild of the previous recovery has ended, and the rebuild takes
  62 scrub cycles and one walk cycle per physical register (128, or 80 in the
  small build). A kept access only delays the rebuild further.

Because 70 is less than 142, the identifier of one recovery has always been
answered when the next recovery restarts, so one identifier reserved for
recoveries is enough, and with slot 4 for thread flushes the pool is two.
Every recovery's restart request then finds slot 4 or slot 5 free. The
difference of 72 cycles also covers a fetch memory that holds
``ifetch_req_ready_i`` low for that long before it accepts the restart.

The request stage no longer waits for the predictor, so a full BTB update
queue, which leaves the predictor idle for a cycle, does not delay a
restart. The restart request is loaded in the cycle of the recovery
broadcast and is valid on the port in the next cycle. It can wait behind a
stalled request already in the register, and for one cycle behind the
other thread's restart, because both threads restart from one broadcast and
the register loads one request per cycle. Without a stall, both restart
requests are therefore valid within 2 cycles of the broadcast, well inside
the 21 cycles (20 for an error that rename found) that the bound leaves after
the broadcast.

Error syndromes
---------------

The syndrome of an error report, as ``ERR_SYNDROME`` shows it in bits 15:0,
depends on the unit that found it.

==========================  ========  ==========================================
Error kinds                 Bits      Content
==========================  ========  ==========================================
Map-table errors            4:0       Architectural register
                            5, 6      Copy A, copy B corrected
                            7, 8      Copy A, copy B uncorrectable
                            9         Copies decode to different values
                            10        Register mapped twice or out of range
                                      (rebuild)
                            12:11     Slot in the rename group
                            14:13     Lookup: rs1, rs2, old mapping of rd, or
                                      rebuild scrub
Free-list and allocation    6:0       Physical register
                            7, 8      Entry parity, pointer parity
                            9         Allocated bit wrong, duplicate or out of
                                      range
                            10        Found when freed at retirement
                            12:11     Slot in the rename group
Reorder-buffer parity and   6:0       Entry
wrong PC                    11:10     Slot in the retire group
                            12 to 14  Parity failed in the dispatch fields,
                                      the next PC or the result (all 0 for a
                                      wrong PC)
Issue-queue parity          3:0       Entry
                            8         Issue port
                            12        Found in register read
                            15:14     Queue (A, B, M)
Store error response        15:0      Bits 15:0 of the store address
Divergence                  6:0       Pair entry (index in partition 0)
                            9         Store views differ (the other fields
                                      agree)
                            11:10     Slot in the retire group
                            12 to 15  Field groups that differ: instruction,
                                      next PC, destination, exception (all 0
                                      with bit 9 clear: one copy waits as a
                                      pair operation while the other is
                                      complete)
==========================  ========  ==========================================

The rebuild takes 190 cycles at full size: 62 to scrub both committed maps,
one entry per cycle, and 128 to walk the physical registers and refill the
free lists. A switch with ``T1_COPY`` or ``T1_RESET`` takes 200 cycles, because
eight cycles of register copies and two for the read and write of the last
group follow the walk. Fetch restarts while it runs, and rename waits for it.

Mode switches
-------------

You start a switch with a privileged write to ``MODE`` (see :doc:`interface`).
The sequencer in ``bsm_redundancy_switch`` then runs the steps below, one
state each. ``STATUS`` bit 2 is set from the cycle after the write until the
cycle of the resume.

==========  ==============================================================  ===========================
Step        Work                                                            Leaves when
==========  ==============================================================  ===========================
Stop        Fetch and interrupts of both threads are stopped from the       No performed access of
            cycle after the access phase of the ``MODE`` write. From the    either thread is left
            same cycle no AMO, SC or device access (or LR of a redundant    unretired (each has retired
            pair) is performed until the apply step, or until the           or been removed by the
            sequencer waits for a recovery. Instructions keep retiring      flush of its trap)
            up to the first such access.
Flush       Retirement is stopped in the request cycle and in the next      Next cycle
            cycle, and the drain flush removes everything unretired of
            both threads, including a waiting ``wfi``
Drain       Fetch, dispatch and interrupts stay stopped                     Both store queues drained,
                                                                            the load/store unit idle and
                                                                            no access performed
Apply       ``cfg`` takes the new configuration, and ``mode_switch`` tells   Next cycle
            rename and the CSR unit what thread 1 becomes
Resume      The resume redirects each running thread and clears its         Next cycle
            predictor history. Fetch and interrupts run again from the
            next cycle, and dispatch waits until rename has rebuilt
==========  ==============================================================  ===========================

An access that the stop holds waits at its head, and the drain flush removes
it with everything else unretired. An access of thread 0, or of a redundant
pair, runs again after the resume in the new configuration. One of thread 1
in split mode goes with the rest of its state when the switch parks thread 1
or makes it a copy of thread 0. A request that entered the data port's
register before the stop stays there until it is accepted. Loads and
committed stores are still sent during the stop, so the store queues drain
as usual.

The configuration changes in exactly one cycle. ``mode_redundant_o``, the
``STATUS`` mode bits and the ``mode_switch`` pulse all change in it, and
no store is released between the end of the drain and that cycle, because
the store queues are empty. Interrupts that became pending during the switch
are taken afterwards by the thread that owns them in the new configuration,
at the PC at which the resume restarts it.

=================================  ============  ============================================
Switch                             ``t1_init``   Work after the drain
=================================  ============  ============================================
Split to redundant                 ``T1_COPY``   Thread 0's architectural registers are copied
                                                 into fresh registers of thread 1 through the
                                                 register file ports, four per cycle. Thread 1
                                                 takes a copy of thread 0's CSR context,
                                                 reporting ``mhartid`` 0. Both resume at thread
                                                 0's architectural PC.
Redundant to split, or starting    ``T1_RESET``  Thread 0 continues at its architectural PC.
thread 1                                         Thread 1's registers are written to zero, its
                                                 CSRs take their reset values and it starts at
                                                 ``T1_VECTOR`` in M mode.
Parking thread 1                   ``T1_PARK``   Thread 0 continues and takes the whole
                                                 machine. Thread 1 keeps no state.
=================================  ============  ============================================

``T1_KEEP`` is never sent, because a write of the configuration in effect is
refused. Every switch ends with the rebuild under the new shares.

Recovery during a switch
~~~~~~~~~~~~~~~~~~~~~~~~

A recovery always goes first, in the configuration in effect. When an error
is reported during the stop, flush or drain steps, or when a switch is
requested while a recovery is pending, the rebuild runs or the replayed
instruction has not yet retired, the sequencer waits with fetch and interrupts
running. The switch stays pending and ``STATUS`` bit 2 stays set. Once the
rebuild has ended and the thread that caused the recovery has retired a
compared instruction, taken a trap or gone to sleep in ``wfi``, the sequencer
starts again at the stop step and sends a new drain flush. A thread with a
restart outstanding, a rebuild running or its replayed pair in flight counts
as busy, so a restart that misses never lets the drain in before the replayed
pair is compared. The retirement of an access that the recovery kept does not
count, because it happens before the rebuild. The replay bound of 24 cycles is
therefore the same as outside a switch. A fault that diverges at every replay never lets the
drain restart, so it reaches the replay limit and ends fatal in the old
configuration. A fatal stop abandons a running switch. Before the apply step
``cfg`` stays as it was, and ``MODE`` reads back the configuration in effect.

Memory ordering
---------------

Loads issue out of order. A load searches the older stores of its thread in
the store queue. The youngest older store that covers all its bytes forwards
its data. A partly overlapping older store, or an older store with an unknown
address that the load-wait predictor flags, holds the load. When a store's
address is computed, younger executed loads of the same thread to overlapping
bytes are marked, refetch at the head and train the load-wait predictor. A
load that executes after a younger load of its thread to overlapping bytes
marks that younger load too, which keeps loads of one address in order.
Misaligned loads, stores and AMOs raise the misaligned exception. A
misaligned or faulting LR raises a load exception (cause 4 or 5), and an SC
or AMO a store/AMO exception (6 or 7).

Stores leave for memory after retirement, in program order per thread.
Device-region accesses are never speculative and are sent once. A store of
one thread to the other thread's reserved doubleword clears that reservation,
and the memory system decides every SC (see :doc:`interface`). In redundant
mode the two copies act as one hart with one reservation, thread 0's, so their
stores never clear each other's.

The load/store unit holds the oldest mark of each thread and writes one mark
per cycle into the reorder buffer. When both threads have a mark, the two are
taken in turn, so a stream of marks from one thread never holds back the
other thread's mark for more than one delivery. The search that finds a load
to mark registers its hit vector, and the mark is chosen from it in the next
cycle. ``mark_pending[t]`` is high from the cycle in which a hit vector of
thread ``t`` is registered and while a mark of thread ``t`` waits, up to and
including the cycle in which it is written, and the reorder buffer retires no
load of that thread meanwhile.

An AMO, SC or device access is sent only when its PC equals ``arch_pc`` of its
thread. A wrong-path access whose kill is still on its way therefore waits
until the kill removes it. Because the flush broadcast comes one cycle after
its cause, a wrong-path load or store may execute, and a load may send its
request, in the cycle before its kill and in the cycle of the kill itself. Such a micro-op is removed by its
branch mask when the kill arrives, and the response of the load is dropped.

Protocol models
---------------

Two models in ``dv/murphi`` check the redundant store release and the retire
pipeline. ``make model`` runs them outside CI.

``release_protocol.m`` models the messages between two copies, the
comparator, the release gate and memory, at two stores to one address, with a
replay, a switch to split mode and an interrupt. The environment chooses no
fault, a transient fault, a permanent fault or an upset in a queued store. The
switch runs the stop step, in which the pairs in flight still retire, then the
drain flush and the drain. The interrupt is taken by both copies at one pair
and never during a switch. Its thread flush clears the failed-replay count,
and committed stores keep leaving meanwhile. The model checks that memory
receives each agreed store exactly once and in order, that no store leaves
before agreement, that a transient fault never ends fatal, that a permanent
fault ends fatal rather than hanging, that the mode changes only with no store
in flight, that nothing retires after the drain flush, and that no pair
retires unchecked in redundant mode. A message that a state does not expect is an
error. Writing it required two decisions that are now rules of this
specification: the comparator takes each copy's results in pair order, and a
switch requested while a replayed pair has not yet retired waits for that
retirement. The model found the second rule: without it, a mode write right
after a divergence drained at once and ran the diverged pair on one copy
unchecked. That counterexample is a case of the mode-switch test plan.

The model restarts a waiting switch when the replayed pair retires or when
the pair takes an interrupt, as Recovery during a switch states. A pair that
retires after such a switch retires in split mode on one copy, unchecked, as
any instruction after the switch does, so the check that no pair retires
unchecked applies to retirements in redundant mode. A diverged pair may retire
in split mode only after a switch that waited for it and restarted on a trap.
A mode write just ahead of a divergence report lets the drain flush remove the
diverged pair before its compare, and the model accepts that outcome as well
as the replay. A transient fault costs at most one replay.

``retire_pipeline.m`` models the compare and retire stages cycle by cycle,
with partitions of four entries, groups of two pairs, four instructions of
which two are stores, completion in any order, one upset in thread 1's copy,
one ordering mark on a load of thread 0's copy and store release under
backpressure. A marked oldest entry takes a thread flush of its
own copy, which then dispatches again from the retired instruction while the
other copy waits. The model checks that every group is read at the head, that
each instruction retires exactly once and in order, that no marked load
retires, that every entry holds the instruction at its offset from the head,
so that entry ``i`` of one partition pairs with entry ``i`` of the other, that
no store leaves before retirement, that one upset costs one recovery and that
a mark costs none.

In every cycle the environment chooses whether the copies dispatch, which
entry of each copy completes, the event and whether the release port is
ready. Most of these choices complete an empty or already complete entry, or
fall in a cycle that ends in a flush and ignores them, so the cycle rule takes
only the choices that can change the next state. Taking every choice reaches
the same 43,343 states, so the model leaves nothing out, but it fires
13,000,209 rules and ran for 353 s under the conditions of the table below.

``make model`` also builds two faulted copies of ``retire_pipeline.m`` from
the patches in ``dv/murphi/faults`` and fails unless the checker reports the
error named at the top of each patch. In ``old_head.patch`` the compare stage
reads the group at the head as it stood at the start of the cycle instead of
at the look-ahead pointer, and it sees the entries as they were before
retirement. This is the double retirement of the review. The checker reports that the compare group is not
at the head, and with that check removed it reports the repeated retirement.
In ``marked_load.patch`` the retire stage compares a marked load like any
other entry, and the checker reports that a marked load retired.

A model must finish within five minutes on one core, and ``make model`` stops
it there. The figures below come from ``make model MODEL_THREADS=1`` on one
core of an eight-core machine, shared with another job, so each run time is
up to twice the processor time of the run. ``retire_pipeline.m`` took 18 s
and 35 s in two such runs.

==================================  ========  ===========  ==================  ========
Model                               States    Rules fired  Result              Run time
==================================  ========  ===========  ==================  ========
``release_protocol.m``              13,106    39,222       No error            0 s
``retire_pipeline.m``               43,343    730,022      No error            18 s
``retire_pipeline.m``, old head     4,572     58,422       Error, as required  3 s
``retire_pipeline.m``, marked load  1,965     2,396        Error, as required  0 s
==================================  ========  ===========  ==================  ========

The models leave out the issue, execution and memory latencies, which they
replace by free interleaving, and the second thread's work in split mode.
