Unit interfaces
===============

The core is split into the units below. Every type named here is defined in
``bsm_pkg``, and every unit port list is fixed by its module header. This
chapter gives the timing and the rules behind those ports, so that each unit
can be built and tested on its own.

Pipeline
--------

============  =======  ==========================================================
Stage         Suffix   Work
============  =======  ==========================================================
Fetch 1       ``_f1``  Predictor thread choice, BTB and counter RAM read
Fetch 2       ``_f2``  Prediction, next predicted PC, target-queue write
Request       ``_rq``  Request thread and slot choice, request register load
Fetch 3       ``_f3``  Prediction check, fetch-queue write, predecode redirect
Decode        ``_de``  Dispatch thread choice, up to three instructions decoded
Rename 1      ``_rn1`` Map reads of both copies, free-list pops, in-group
                       dependence
Rename 2      ``_rn2`` SECDED correction, copy comparison, map writes
Dispatch      ``_ds``  Reorder buffer, load/store queue and issue-queue writes,
                       ready-table read, checkpoint writes
Issue         ``_is``  Wakeup and select
Register read ``_rf``  Payload and register read, payload parity check
Execute       ``_ex``  ALU and branch, address generation, ``_ex1`` to ``_ex4``
                       for multiplies
Writeback     ``_wb``  Register write, completion, branch resolution
Compare       ``_cm1`` Read of each partition's oldest entries
Retire        ``_cm2`` Retirement, architectural updates, store release
============  =======  ==========================================================

Front end
---------

``bsm_fetch`` keeps a fetch target queue of ``FTQ_DEPTH`` blocks and a fetch
queue of ``FQ_DEPTH`` instructions per thread (32 and 32 at full size). The
specification (Front end) gives its stages and rules. Its ports are those of
the previous front end, apart from the identifiers of the fetch port, which
grew to ``IFETCH_ID_W`` (4) bits for the four sequential slots per thread.
The larger queues add about 16,000 flops, counted from the field widths
and not yet from synthesis: the target queues of 264-bit entries hold
16,896 bits (8,128 before), the fetch queues of 176-bit entries 11,264
(5,632 before), and the two more slots per thread about 1,700.
Its
outputs ``fq_head_o[t][k]`` are the ``k``-th oldest entries of thread ``t``, valid
for ``k < fq_count_o[t]``, both driven from flops. ``bsm_thread_select`` chooses
one thread in ``_de`` and pops up to ``GROUP_WIDTH`` entries with ``fq_pop_i``,
which takes effect at the clock edge. The chosen entries go to ``bsm_decode`` on
``de_entry_o`` in the same cycle, and decode registers the micro-ops into
``_rn1``.

Every control-transfer instruction carries the index of its fetch block in the
fetch target queue (``ftq_idx``). The queue entry holds the block's prediction
state: the global history and the return-stack pointer and top at prediction,
and the counter row read for the prediction. These are the fetch-side part of
the branch checkpoint. Fetch frees queue entries when the last instruction of
a block retires, and the predictor skips a thread whose target queue is full.

The global history takes one bit for every predicted branch of a block up to
its predicted-taken transfer, a zero for each branch ahead of the last one and
the last one's direction. A branch kill restores the history of its block from
the target queue, adds a zero for every predicted branch of the block ahead of
the mispredicted transfer, and then the branch's outcome. A loop whose branch
shares a block with the branch that closes the outer loop then still sees its
exit in the history.

The BTB has two ways of ``BTB_SETS`` sets, and each entry predicts one
transfer of a fetch block. The set is taken from the block address just above
the block offset, with the parity of the tag bits added to its top bit
(``btb_set`` in ``bsm_fetch_pkg``), and the tag holds the next 16 address
bits. The two harts' programs usually lie at the same offsets of code regions
whose addresses differ in one tag bit (4 MB apart in the test programs).
Their transfers then fall into different halves of the sets, so each thread
keeps up to 2 KB of hot code without evicting the other's entries. Programs
2 KB apart in regions of equal parity also keep to their own sets. The index
depends on the address alone, so the two copies of a redundant pair, which
fetch the same path, read and train the same entries. The counter table is
indexed alike for both threads.

A direct jump (``jal``) whose target was not predicted is redirected by fetch in
``_f3`` from predecode, so a ``jal`` never mispredicts later and needs no
checkpoint. Conditional branches and ``jalr`` take a checkpoint
(``needs_ckpt``).

The head block of each thread is predecoded in the cycle before ``_f3``,
beside the choice of the block, and the results (the instruction class and
every ``jal`` target) enter the ``_f3`` register with the block. The block
enters the register in fetch order, as four lanes: lane 0 holds the slot of
the fetch PC and each further lane the next slot, so the lanes past slot 3
wrap to the unfetched slots ahead of the start. Each lane also holds its slot
number and whether it was fetched and ends the block. The turn is selected by
the start slot of the thread's oldest request, which comes from a register,
so the response from the port passes one multiplexer more. In ``_f3`` fetch
only checks the prediction against them and builds the queue entries, each
lane from its own bits of the register.
The fetch queue keeps its ``GROUP_WIDTH`` oldest entries in a head register and
the others in a circular buffer of ``FQ_DEPTH - GROUP_WIDTH`` entries behind
it. Before the pop is known, the queue lines up the candidates for the head:
the head entries, the buffer's three oldest entries read at a registered
pointer, and the new block placed behind the stored entries. ``fq_pop_i`` then
only selects the head's next entries among these six, and adds to the buffer's
read pointer. A head without a pop keeps its entries, or takes the new block,
through the same select instead of a load enable. New entries that fall behind
the head are written into the buffer without waiting for the pop, and an entry
that the same pop takes into the head is passed over by the pointer. The
capacity stays ``FQ_DEPTH``, and a written entry reaches ``fq_head_o`` at the
next edge as before.

The target queue registers its retirement index and its read indices itself
(the training reads, loaded with each resolution, and the flush read, loaded
with the kill), as well as its occupancy ``count_o``. Each takes effect in the
same cycle as before, and no index flop of the caller drives the queue's
decoders across the module border. The room check of ``_f1`` starts from
flops of ``bsm_fetch`` instead: the queue gives the room for one block and for
two after the current cycle (``room_next_o``), and fetch registers both. The
caller never allocates in the cycle of a cut or a clear, so the allocation
alone enables the entry writes, and the fetch checker asserts it.

Resource accounting
-------------------

Groups are never stalled between ``_de`` and ``_ds``: a group chosen in ``_de``
reaches ``_ds`` three cycles later unless a flush of its thread kills it. Thread
select therefore checks every resource before it chooses a group. Each owner
reports a registered free count per thread (reorder buffer, load queue, store
queue, free list, checkpoints) or an occupancy (issue queues), and thread
select subtracts what the groups in ``_rn1``, ``_rn2`` and ``_ds`` will still
take. Rename takes physical registers and checkpoints in ``_rn1``, and the
reorder buffer, the load and store queues and the issue queues take their
entries in ``_ds``. Each owner's count shows a take from the next clock edge.
Free counts may lag a release by a cycle, which only delays a group. Thread
select registers the room that the owners' counts, the groups in flight and
the group it chooses in the same cycle leave, so each check of a group
compares against flops. The room left after every count that a group can
take is formed ahead of the choice, which then only selects one. A take shows in that room at once and a release one
cycle after the owner's count shows it, so the room never exceeds what is
free, and no share or cap is passed even when entries are released in the
cycle that fills them. A group needs, per thread:

- one reorder-buffer entry per micro-op,
- one load-queue entry per load, one store-queue entry per store, and one
  load-queue entry per AMO, LR or SC,
- one physical register per micro-op that writes ``rd`` (not ``x0``),
- one checkpoint per micro-op with ``needs_ckpt``,
- one issue-queue entry per micro-op in its queue, within the thread's cap of
  the configuration and within the queue's free entries.

A group is cut at the first micro-op that does not fit, and at the second
head-only micro-op. A micro-op with an exception from fetch or decode takes a
reorder-buffer entry only, and is written complete.

Dispatch
--------

In ``_ds`` thread select writes the group into the reorder buffer, the load and
store queues and the issue queues, all of the same thread. The reorder buffer,
load queue and store queue report the next ``GROUP_WIDTH`` indices of each
thread's partition (``rob_alloc_idx``, ``lq_alloc_idx``, ``sq_alloc_idx``), and
the ``k``-th micro-op that needs an entry takes the ``k``-th index. The issue
queue chooses its own free entries. ALU operations alternate between queues A
and B to balance them, multiplies, divides and CSR instructions go to queue B,
and loads, stores and atomics go to queue M. ``FU_SYSTEM`` micro-ops (``ecall``,
``ebreak``, ``mret``, ``wfi``, ``fence``, ``fence.i``) and micro-ops with an
exception go to the reorder buffer only, written complete.

Rename 2 forms the reorder-buffer fields that need logic (``rob_early_t``): the
next PC (``pc + 4``), the ``mtval`` of a fetch or decode exception and the
parity of each field group, and the dispatch register carries them. Thread
select adds the load and store queue indices to the info parity and takes this
cycle's checkpoint releases off the branch mask and its parity. The reorder
buffer's write cycle then holds only the bank steering and the entry mux. The
reorder buffer keeps each thread's tail bank in flops and registers a mark of
the entries that each thread's next group will take, so an entry's payload
flops load dispatch data only in the cycle in which dispatch writes that entry.

A micro-op whose ``hold`` bit is set (rename found a bad register) is not
dispatched, nor is anything after it in the group, and a recovery flush
follows.

Issue, wakeup and bypass
------------------------

Each queue selects the oldest ready entry per port. Queue A has port 0 (ALU 0),
queue B has port 0 (ALU 1) and port 1 (multiply and divide), queue M has port 0
(load/store). The issue ports of the core are numbered 0 (ALU 0), 1 (ALU 1), 2
(multiply and divide) and 3 (load/store), and so are the writeback ports.

The wakeup buses, in the order of ``wakeup_i``, are:

=====  ========================  =============================================
Bus    Source                    Timing
=====  ========================  =============================================
0      Queue A select            Cycle of select, for single-cycle operations
1      Queue A delayed           Cycle of a load hit confirm, for operations
                                 selected on its speculative wakeup
2      Queue B select            As bus 0, except for CSR instructions
3      Queue B delayed           As bus 1, and for a CSR instruction the
                                 cycle of its execute stage
4      Multiply and divide       Multiply: three cycles after its select.
                                 Divide: between three cycles and one cycle
                                 before its writeback
5      Load/store unit           Load hit: speculative, four cycles after the
                                 load's select. Miss, forward, atomic or device
                                 access: not speculative, in the cycle in which
                                 its data is on the load/store writeback bus
=====  ========================  =============================================

The rule behind the table: a consumer woken in cycle ``c`` can be selected in
``c+1``, reads its operands in ``c+2`` and executes in ``c+3``. Its producer's
result must be on a writeback bus in ``c+3`` or earlier. The bypass forwards a
writeback bus into the execute stage in the same cycle, and a register write
into a register read in the same cycle. An ALU operation selected in ``n``
executes in ``n+2`` and is on its writeback bus in ``n+3``, so a dependent ALU
operation is selected in ``n+1``. A multiply selected in ``n`` is in ``_ex1`` to
``_ex4`` in ``n+2`` to ``n+5`` and on its writeback bus in ``n+6``. A load
selected in ``n`` adds its address in ``n+2`` and sends its request from the
port register in ``n+3``. On a hit the response arrives in ``n+6`` and the data
is on the load/store writeback bus in ``n+7``.

The load-to-use latency, counted between the selects of a load and of its
consumer, is five cycles for a hit (``n`` and ``n+5``). A miss wakes the
consumer on bus 5 in the cycle in which its data is on the writeback bus, which
is two cycles after the response arrives, so a miss answered ``k`` cycles after
its request is accepted gives ``k+6`` cycles. Both figures include the cycle in
the port register, from which every data request leaves.

A speculative wakeup (load hit) is confirmed or cancelled by ``load_confirm``
three cycles later (``n+7`` for a load selected in ``n``), in the cycle in which
the consumer selected on it is in execute. The confirm leaves a flop of the
load/store unit, because the response that decides it arrives from the data
port in ``n+6``. On a cancel the consumer in execute is dropped: it does not
complete, resolve a branch or wake anything, and its entry goes back to
waiting with the ready bit of the load's register cleared in every entry. Its
register write may still happen, which is harmless because nothing reads that
register before the consumer runs again and wakes it. A consumer selected on a
speculative operand keeps its queue entry until the confirm and does not
broadcast at select. On the confirm it broadcasts on its queue's delayed bus
and frees the entry, so a miss cancels one level of dependants and never a
dependant of a dependant. The confirm with a hit also acts as a wakeup of the
load's register for entries that were not yet ready. A cancelled load's later
data return broadcasts again on bus 5.

The queue carries the index of a speculative issue into execute and, when the
confirm of that cycle is not a hit, drives ``cancel_o`` for the port. The
bypass clears the valid of that port's ``exec_t``, so the ALUs, the multiply
and divide unit and address generation never see a cancelled consumer, and
its register write does not happen either. The queue does not compare the
confirm's register with the consumer's sources. A speculative operand is
usable only in the cycle after its wakeup, and the single load port confirms
each speculative wakeup exactly three cycles after sending it, so the confirm
in the consumer's execute cycle is always that of its load. The issue-queue
checker asserts this.

Every wakeup, confirm and ready input of the issue queues comes directly from
a flop of the unit that drives it, with no logic between the flop and the
port, so no select or ready path starts in another unit's queue.

A unit never broadcasts a wakeup or completes a micro-op that a flush or
branch kill has removed. A register write in the cycle of the broadcast that
kills its micro-op can still happen (Timing decisions). The ready table in rename is set by
non-speculative wakeups and hit confirms, and cleared when the register is
allocated.

Execution and completion
------------------------

Decode clears ``rs1_used`` and ``rs2_used`` for ``x0`` and for operands that an
instruction does not read, and ``rd_used`` for ``rd == x0``. The bypass gives 0
for an unused source, and the execution unit then picks the PC or the
immediate where ``src1_pc`` or ``src2_imm`` is set.

Writeback ports drive ``wb_t`` into the register file and bypass, and
completion ports drive ``complete_t`` into the reorder buffer. Completion ports
are 0 (ALU 0), 1 (ALU 1), 2 (multiply and divide), 3 and 4 (load/store). An ALU
completes a control transfer with ``next_pc_valid`` and the resolved next PC.
Otherwise the next PC stays the ``pc + 4`` that rename 2 formed. A completion with
an exception carries ``mtval`` in ``value``.

ALU 1 executes CSR instructions. Decode places the CSR address in
``imm[11:0]`` and, for the immediate forms, ``zimm`` in ``imm[16:12]``. In its
execute stage it sends
``csr_access_t`` to ``bsm_csr``, which returns the old value and an illegal
flag in the same cycle. The CSR unit keeps the new value pending and writes it
when the instruction retires (``retire_t.fu == FU_CSR``), so a flush drops it.

ALU 1 registers the old value and the illegal flag at the end of the execute
stage and completes a CSR instruction one cycle later than other operations.
This keeps the CSR read out of the writeback and completion flops. Queue B
selects nothing for port 0 in the cycle after it selects a CSR instruction, so
the late writeback never meets another one, and it wakes the destination on
its delayed bus in the execute cycle instead of at select. A thread flush that
comes in the extra cycle drops the completion.

Each CSR instruction therefore retires one cycle later. The later wakeup
delays no instruction that retires, because a CSR instruction runs only at the
head and retires with a refetch, and every younger instruction of its thread
is fetched again. Code that runs many CSR instructions in a row pays the
extra cycle for each of them, and code without CSR instructions is not
affected.

Each CSR context decodes the address on its own. The performance counters
and events (``mhpmcounter3`` to ``mhpmcounter31``, ``mhpmevent3`` to
``mhpmevent31`` and ``hpmcounter3`` to ``hpmcounter31``) are recognized by
their address ranges and hold no state, so they read 0 and a write to them
retires without effect. A U-mode access to a counter from 0xC00 to 0xC1F is
refused unless its bit in ``mcounteren`` is set, and only CY and IR can be
set. ``mstatus.MPRV`` and ``menvcfg.FIOM`` are kept and read back, but they
drive nothing, because the core has no address translation or memory
protection and its fences already order device accesses as they order
memory. ``menvcfg`` is carried by a context copy with the other registers.

Branch resolution and flushes
-----------------------------

Each ALU drives ``br_resolve_t`` from its writeback stage. The flush arbiter
in ``bsm_redundancy`` turns the resolutions, the thread flush requests and the
controller's own causes into flushes and checkpoint releases, and registers
them. Every branch kill, flush and release is therefore broadcast from a flop
in the cycle after its cause:

- A mispredict becomes a branch kill ``flush_o[t]`` with ``kind ==
  FLUSH_BRANCH``, the branch's checkpoint, its ``ftq_idx``, the outcome and the
  redirect target. When both ALUs mispredict in one thread, the older wins. A
  branch is older than another when the other's ``br_mask`` has its
  checkpoint bit set.
- A correct branch with a checkpoint becomes ``br_clear_o``.

A resolution whose micro-op is killed by the broadcast of its own cycle is
ignored. The ALU already drops it, and the arbiter applies the same test to
what it receives. When a thread mispredicts in two consecutive cycles, the
younger branch first gives two kills with the older checkpoint last, while the
older branch first gives one kill, which drops the younger resolution.

The ALU decides the mispredict in execute. It compares the branch target and
the link PC with the predicted next PC while the condition settles, and the
condition then picks one of the two results. Every field of ``br_resolve_t``
leaves a flop of the writeback stage, and only its valid passes the kill test
against the broadcast of that cycle (``is_killed``), so the arbiter's path
from a resolution to its broadcast register starts with a few gate levels.
The completion valid takes the same test and nothing else.

The redirect of a mispredict reaches fetch in the cycle after the branch's
writeback stage, so the mispredict penalty is one cycle longer than the
pipeline table suggests. Wrong-path micro-ops can issue, execute and send a
memory request in that extra cycle.

The flush arbiter decodes each channel before its broadcast register:
``kill_all`` is set for a thread, recovery or drain flush, and ``kill_mask``
holds the checkpoint bit of a branch kill. A checkpoint release carries its
one-hot ``mask``. A holder therefore tests a micro-op with one AND-OR of its
mask against flops (``is_killed`` and ``mask_cleared`` in ``bsm_pkg``).

Every holder of a micro-op applies, every cycle and also to what it writes in
that cycle:

- a branch kill of thread ``t`` and checkpoint ``c``: remove every micro-op of
  ``t`` whose ``br_mask[c]`` is set. The front end (fetch queue, ``_de``,
  ``_rn1``, ``_rn2``, ``_ds``) removes every micro-op of ``t``, because all of
  them are younger than a dispatched branch.
- a checkpoint release of thread ``t`` and checkpoint ``c``: clear
  ``br_mask[c]`` of every micro-op of ``t``.
- a thread flush or recovery flush of thread ``t``: remove every micro-op of
  ``t`` that has not retired. Committed stores stay.

The thread flush with which an AMO, LR or SC retires keeps the LR
reservation, which every other thread flush, every recovery flush and every
mode switch clears, so that an SC can follow its LR. The load/store unit
recognises it by the atomic retiring in the cycle before the broadcast, or in
the cycle of the broadcast.

The broadcast has one channel per thread, and the priority among flush kinds
applies within a thread only: fatal, recovery flush, drain flush or resume,
thread flush, branch kill. A flush that loses is dropped with its redirect,
and so is the release of a checkpoint of a thread that is flushed in the same
cycle. A branch kill of one thread is never dropped for a flush of the other.
A recovery or fatal flush fills both channels. A drain flush is a thread flush
of both threads without a redirect. A resume is a thread flush of each
running thread, with a redirect to ``resume_pc`` and ``clear_predictor`` set.
A flush carries ``redirect`` and ``target`` when fetch must restart. A recovery
flush is issued even while an access is performed. The controller decides it
from ``performed_next``, the next state of ``performed_pending``, so an access
accepted in the decision cycle counts too. The thread of such an access gets
``flush_keep`` with the broadcast and its ``target`` is the access's next PC.

Retirement
----------

The reorder buffer retires up to ``GROUP_WIDTH`` instructions per thread per
cycle on ``retire_o[t]``, oldest in slot 0. In split mode one thread retires
per cycle, round-robin among threads that can. Retirement is seen in the same
cycle by rename (committed map, previous mapping freed), the load/store unit
(store committed, load entry freed), the CSR unit (pending write, ``minstret``)
and fetch (fetch target queue freed). ``commit_trace_o`` and ``trap_trace_o``
carry the same events for the bound commit monitor.

At most one store retires per thread per cycle, so the first view of the
thread (``store_view_i[t][0]``) describes it, and the commit trace takes its
address, size and data from there. An instruction that traps does not retire
and is not on the commit trace. Its trap is on the trap trace.

An exception, interrupt, ``mret`` or refetch at the head is raised on
``trap_req_o`` or ``mret_o`` (the CSR unit updates its state at the clock
edge and returns the vector or ``mepc`` in the same cycle) and on
``tflush_req_o``, which the redundancy controller turns into a thread flush
with a redirect. Nothing younger retires in that cycle.

A load of thread ``t`` does not retire in a cycle in which
``mark_pending_i[t]`` is high, nor in the cycle after one in which it was high,
which is the ``_cm1`` read of that load. A mark written by ``refetch_i`` in the
``_cm1`` cycle of an entry is carried into ``_cm2`` with it, so the entry
refetches. You can therefore drive ``mark_pending_o`` from the mark arbiter's
flops without covering the cycle in which the mark leaves.

In redundant mode both threads retire on ``retire_o`` in the same cycle with
the same count, and ``retire_o[0][j]`` and ``retire_o[1][j]`` are the copies of
one instruction. Their ``commit_trace_o`` entries are both valid. The units
that take retirement must therefore accept both threads in one cycle, which
split mode never asks of them. The retire stage uses the inputs below for the
pair as a whole.

=========================  ====================================================
Input                      Use in redundant mode
=========================  ====================================================
``irq_pending_i``          Interrupt taken only when both threads' bits are set
``irq_cause_i``,           Thread 0's value for both copies
``priv_i``,
``wfi_legal_i``
``wfi_wake_i``,            Both threads' bits must be set
``sq_drained_i``
``mark_pending_i``         Either thread's bit holds the load pair
``store_view_i``           Compared in ``_cm1``, and the registered outcome that
                           names the slot's stores decides in ``_cm2``
``retire_stop_i``          Either thread's bit stops the pair
``pair_wait_i``            A copy whose bit is set while the other copy's head
                           is complete diverges, unless a bit of
                           ``performed_pending_i`` is set
=========================  ====================================================

Traps, interrupts, ``mret`` and the refetch after a serializing instruction
are raised on ``trap_req_o``, ``mret_o`` and ``tflush_req_o`` of both threads
in the same cycle, with the same cause, and ``wfi_wait_o`` of both threads is
set while the pair waits in ``wfi``. A copy whose head carries a refetch mark
raises ``tflush_req_o`` of its own thread alone (``TFLUSH_REFETCH``, target
its architectural PC), and the other copy waits until the flush has refilled
it. A divergence is reported on ``err_o`` with ``ERR_DIVERGENCE`` and thread
0, with the syndrome given in the specification, and neither copy retires
until the recovery flush arrives. The comparator flags come from flops
(``bsm_rob_compare``), so redundant mode adds no wide comparison to ``_cm2``.
The comparison of ``pair_wait_i`` is made in ``_cm1`` and registered with the
other flags. The head pair's instruction group is registered on its own as
well, and ``head_words_agree_o`` is set from it in the next cycle, so the
load/store unit can take it straight into its port choice. The load/store
unit's bound checker asserts that no pair operation is sent or failed while
the flag is clear. A kept pair is not compared, and retires from its copies
once both entries are complete. The reorder buffer's bound checker asserts
that two valid heads of a pair that carry no refetch mark, pass their parity
check and differ in PC or word are flushed within eight cycles unless
retirement is stopped, that the same holds for a pair that agrees while one
copy is complete and the other waits as a pair operation, and that a kept pair
is never reported as divergent.

Store comparison
----------------

The load/store unit drives ``STORE_VIEWS`` (2) views per thread on
``store_view_i``, the thread's oldest stores not yet retired in age order. Each
view carries the store's reorder-buffer index (``rob_idx``) and store-queue
index (``sq_idx``) beside its address, size and data, and every view leaves a
flop. In ``_cm1`` the comparator compares view ``v`` of thread 0 with view
``v`` of thread 1 and registers one outcome per view.

================  ===========================================================
Outcome field     Content
================  ===========================================================
``valid``         Both views valid and both addresses known
``rob_idx[t]``    Reorder-buffer index of thread ``t``'s view
``sq_idx[t]``     Store-queue index of thread ``t``'s view
``equal``         Address, size and data agree
================  ===========================================================

In ``_cm2`` a store pair in slot ``j`` takes only a valid outcome whose four
indices are those of the slot's two entries. It retires when that outcome is
``equal`` and diverges when it is not. A store pair that no outcome names
waits in ``_cm2`` and is never a divergence. Two views are enough because the
look-ahead read assumes that the group in ``_cm2`` retires whole, with at most
one store, so the first store of the group in ``_cm1`` is always the oldest or
the second-oldest store not yet retired. A store pair that heads the group
after a store pair therefore retires in the next cycle, on the second view.

The outcome is formed from views of the cycle before ``_cm2``, so the path from
``store_view_i`` ends at a flop and no path runs from the port through the
comparison to ``err_o`` or ``retire_o``. This adds no cycle to store
retirement or to divergence detection, because a store's queue entry takes its
address and data two cycles before its completion reaches the reorder buffer,
and its views are compared by the time its entry is read in ``_cm1``. The
bound checker asserts that every store pair that retires in redundant mode had
an agreeing view pair naming both its entries in the cycle before, that a
store divergence names a slot whose views differed, and that at most one
outcome matches a slot.

Head-only operations
--------------------

CSR instructions, atomics, LR, SC, ``fence``, ``fence.i``, ``ecall``,
``ebreak``, ``mret``, ``wfi`` and every device-region access execute only at
the head of their partition. The issue queue holds such an entry until its
``rob_idx`` equals ``rob_head_i`` of its thread, and for a memory operation also
until ``sq_drained_i`` of its thread is set. A device access is only known
after address generation, so the load/store unit holds a load or store whose
address falls in the device region until it is at the head and the thread's
committed stores are drained.

An atomic, SC or device access is performed once its request is accepted.
From then on ``performed_pending_o`` of its thread is set until its response
arrives, its destination is reported on ``pending_preg_o`` and no interrupt
is taken. No flush removes it, and a recovery flush keeps it at its head. It
completes, and retires, with its response. ``fence``, ``fence.i``, an atomic or LR with ``aq`` set, and
every CSR instruction, SC and ``mret`` retire with a thread flush that
refetches the next instruction, so that no younger instruction has executed
before them. An interrupt pending at their retirement replaces that refetch,
as the specification states. After a CSR instruction or ``mret``, and after a
device access that retires alone because an interrupt is pending and enabled,
the interrupt or the refetch is raised from the next cycle on, and until then
``head_idx_o`` holds the retired entry and ``free_count_o`` leaves it out. The
CSR unit tells the reorder buffer on ``wfi_legal`` whether a thread may run
``wfi``, which it may in M mode, and in U mode while ``mstatus.TW`` is clear.
A ``wfi`` that may not run is an illegal instruction. One that may run waits
at the head until an interrupt is pending in ``mip`` and enabled in ``mie``,
whatever ``mstatus.MIE`` says, and then retires.

Errors
------

Each unit reports at most one error per cycle on ``err_t`` to the redundancy
controller, with the syndrome given in the specification. The controller
counts, reports and recovers as the specification's error table says.

Redundant mode and mode switches
--------------------------------

The buses below connect the units for redundant mode and mode switches.

==========================  ======================  ===================  ========================================
Signal                      From                    To                   Meaning
==========================  ======================  ===================  ========================================
``cfg``                     ``bsm_redundancy``      every unit           Configuration in effect, from a flop
``mode_switch``             ``bsm_redundancy``      rename, CSR          One-cycle ``switch_t`` in the first
                                                                         cycle of a new configuration, with the
                                                                         state that thread 1 takes
                                                                         (``t1_init_e``)
``performing``              ``bsm_lsu``             ``bsm_rob``          The access that the load/store unit
                                                                         performs in this cycle, by thread. The
                                                                         reorder buffer takes no interrupt of
                                                                         the thread while it is set
``access_stop``             ``bsm_redundancy``      ``bsm_lsu``          Set in the stop, flush and drain steps
                                                                         of a switch, from the sequencer's state
                                                                         register. The data port then takes no
                                                                         head operation and no AMO or SC of the
                                                                         address stage, which waits at its head
``flush[t].clear_predictor`` ``bsm_redundancy``     fetch                Restart of a thread after a switch:
                                                                         clear its global history and return
                                                                         stack
``rf_copy``                 ``bsm_rename``          ``bsm_rf_copy``      Up to ``NUM_WB_PORTS`` register copies
                                                                         per cycle while the rebuild runs
``mark_pending``            ``bsm_lsu``             ``bsm_rob``          An ordering mark of the thread waits
                                                                         in the load/store unit
``arch_pc``                 ``bsm_rob``             ``bsm_lsu``          Architectural PC, checked before a
                                                                         performed access leaves
``csr_err``                 ``bsm_csr``             ``bsm_redundancy``   Operands of a paired CSR access differ
``pair_wait``               ``bsm_lsu``             ``bsm_rob``          In redundant mode, an AMO, LR, SC or
                                                                         device access of the thread waits at
                                                                         its head for the other copy. From a
                                                                         flop, one cycle after the head state
``head_words_agree``        ``bsm_rob``             ``bsm_lsu``          In redundant mode, the head pair was
                                                                         compared equal on PC and instruction
                                                                         word. From a flop, clear in the cycle
                                                                         after a retirement or flush of either
                                                                         copy. No pair operation is sent or
                                                                         failed while it is clear
``performed_next``          ``bsm_lsu``             ``bsm_redundancy``   ``performed_pending`` of the next cycle
``flush_keep``              ``bsm_redundancy``      rename, ROB          With a recovery broadcast: the thread's
                                                                         performed access stays at its head, and
                                                                         rename keeps the thread's state
``rebuild_start``           ``bsm_redundancy``      rename               Start the rebuild: with a recovery that
                                                                         keeps nothing, or once no kept access is
                                                                         left at a head
``rob_kept``                ``bsm_rob``             fetch                The thread's head was kept. Its
                                                                         retirement frees no fetch target queue
                                                                         entry
``sq_drained``              ``bsm_lsu``             ``bsm_redundancy``   No committed store of the thread waits
``fault_fatal_o``           ``bsm_redundancy``      ``bsm_lsu``          The core has stopped. Responses still
                                                                         update the queues, but write no
                                                                         register, complete no entry and report
                                                                         no store error
==========================  ======================  ===================  ========================================

``bsm_rf_copy`` borrows read port ``k`` and write port ``k`` of the register
file for ``rf_copy[k]``. It reads ``src`` in the cycle of the request and
writes ``dst`` (the value, or zero when ``zero`` is set) one cycle later.
Copies are sent only while the rebuild runs after a switch, when no micro-op
is in flight, so they never meet a result on a write port.

Timing decisions
----------------

The rules below were settled while the units were built. Verification relies
on them.

- Free counts and occupancies come from flops. The issue queues count last
  cycle's entries plus last cycle's writes, so they never lag a write and
  lag a release by one cycle. The load and store queues lag kills and
  retirements by one cycle.
- Every signal that one unit passes to another for use in the same cycle at
  retirement, rename, dispatch or fetch (``sq_drained``, the store views,
  ``mark_pending``, free counts, occupancies and the in-flight counts of
  fetch choice) leaves a flop of the driving unit. A state that must be
  seen at once by its receiver is registered from the driver's next state,
  not a cycle late, unless this chapter states the lag.
- Every output of the data port leaves a flop of the port register, and the
  valid is registered together with the free identifier of the next cycle.
  When the register is free or its request is accepted, it is loaded with
  the load or atomic of the address stage, or else with the unit's own choice
  of a head operation (AMO, LR, SC or device access), a load sent again or a
  committed store. A load is written to the load queue as waiting to be sent,
  is offered for exactly one cycle, and is sent again from the queue when it
  is not accepted then. A load sent again
  is not chosen while the address stage holds a load or atomic, so that a
  result made in the address stage (a misaligned access or a failed SC) can
  enter the load pipeline in the next cycle.
- A broadcast in the cycle in which a request is chosen keeps it out of the
  port register. A load or LR that a broadcast kills while it is on the port
  is still offered in that cycle, and when it is accepted its response is
  dropped by identifier. An AMO, SC, device
  access or pair operation is recorded as performed when it enters the port
  register, stays there until it is accepted, and is no longer killed.
  Its load-queue entry stays through every flush until the response arrives,
  and then through every flush but the thread flush of a trap on the access.
  The response of a pair marks the entries of both copies, so that the trap
  frees both. A head operation is the oldest micro-op of its thread, so only
  a thread, recovery or drain flush can reach it. A committed store waits in the
  register while ``store_release_allow`` of its thread is high and is dropped
  when it goes low, so a store already on the port can still leave in the
  cycle in which a fatal stop is decided. Committed stores of one thread can
  leave in consecutive cycles in split mode, and every second cycle in
  redundant mode.
- Training writes the counter table through the RAM's write mask, so an
  update changes only its own counter. A prediction whose ``_f1`` falls in
  the third cycle after the branch's writeback or later reads the trained
  counter (later while the update queue holds older updates). The write is
  registered in front of the RAM and lands at the end of that cycle, so a
  read of the line in that cycle gets the registered write merged into its
  data. After reset the table stays busy for one cycle after the last line
  of its initial sweep.
- Training steps the latest value of a counter, not the row that the target
  queue kept at prediction. ``bsm_fetch_train`` keeps the counters sent in
  the last cycle in flops and records them a cycle later in a table of 16
  counters (``RECENT_ENTRIES``), by row and column. A training whose counter
  is held in either starts from the held value, the flops taking precedence,
  and otherwise from the kept row. A second training of the same counter in
  one cycle starts from the first one's result. A held counter is rewritten
  in place, and a new one takes the entries in turn. The table is written
  from the flops so that its write enables do not wait for the training's
  read of the target queue. The predictor runs up to a target queue
  ahead of resolution, so without the table a loop's exit stepped down a
  counter that the loop's earlier trips had stepped up since its
  prediction. The BTB test for a mispredict on direction alone still reads
  the counter of the prediction. A training that the update queue drops
  stays in the table, which then differs from the counter table by one step
  until that counter trains again. No drop was counted in any throughput
  window.
- BTB updates (the predecode correction and both trainings of a cycle) wait
  in an eight-entry queue in front of the single-port BTB RAMs, and the
  oldest is written in a cycle without a predictor read. Once the queue holds
  two updates, so that it can still take two cycles of three pushes, or its
  oldest has waited 31 cycles, the predictor leaves the cycle without a read,
  so updates are written even when the predictor never idles. The request
  stage does not wait for it. A taken branch that
  the BTB held at its slot and whose counter predicted it not taken
  mispredicted on direction alone, and training leaves its entry unchanged
  rather than queueing a copy of it. An update must never be dropped, and the
  fetch checker asserts it. In redundant mode only thread 0 pushes updates.
- The request stage decides from registered state: the slot bits, the
  fetch-queue count, the blocks in flight, the target-queue pointers and the
  ICOUNT counts. A flush broadcast, which comes from a register, can load its
  redirect request in its own cycle. The port's ready gates only the load
  enable of the request register and of the slot that it takes.
- The block for ``_f3`` is chosen and predecoded a cycle ahead and held in a
  register.
  The oldest block of a thread whose response has arrived, or arrives in that
  cycle, is taken, alternating between the threads when both have one, and
  its slot is free for a request in the next cycle. A flushed thread is left
  out of that choice. A block taken in a cycle in which predecode redirects
  its thread is dropped, and a ready block of the other thread then waits one
  cycle.
- A predecode redirect moves the predicted PC, the global history and the
  target queue in its own cycle, but it restores the return stack and sends
  its BTB update one cycle later. Its thread has no live block in ``_f2`` in
  that cycle, and the restarted block reads the return stack in its ``_f2``,
  two cycles after the redirect. Its redirect request is loaded from a
  register in the next cycle.
- A block is delivered only when its prediction is in its slot. A request
  loaded before its block was predicted (a redirect or guessed request) takes
  the prediction when the predictor writes the block into the target queue.
- Fetch frees target-queue entries one cycle after the retirement that
  releases them. A retirement in the cycle of a thread or recovery flush
  frees nothing, because the flush empties the queue.
- The ICOUNT counts leave flops of thread select and show the stages and
  issue queues of the cycle before. Fetch uses them without a further
  register.
- The address of the next sequential block is computed when a request is
  loaded, kept with it, and used by ``_f3`` for the fall-through targets.
- The outputs of rename in ``_ds`` come from flops, so thread select applies
  a flush or checkpoint release of the ``_ds`` cycle itself. The ready bits
  include the wakeups and hit confirms of that cycle.
- A checkpoint taken in ``_rn2`` is written in ``_ds``. Rename registers each
  slot's destination and its old mapping, and builds the image of a slot from
  the speculative map, which by then holds the whole group, by taking back
  the writes of the younger slots. No restore can read the checkpoint before
  the write, because its branch resolves in ``_wb`` at the earliest. A
  checkpoint released in ``_ds`` is written all the same and is rewritten
  before its next use.
- A speculative ready bit can be used only in the cycle after the load's
  wakeup. The load/store unit confirms or cancels every speculative wakeup
  exactly three cycles later, unless a flush intervenes, and sends no other
  wakeup of that register in between. A load whose request is not accepted in
  the cycle after its address stage gets no speculative wakeup. It is sent
  again and woken in the cycle in which its register is written.
- The load/store unit chooses the wakeup of bus 5 and the confirm one cycle
  ahead and drives both from flops. Neither is gated by the broadcast of the
  cycle in which it leaves. Every consumer that such a wakeup or confirm
  reaches is younger than the load and is killed by the same broadcast, and
  the ready bit that a confirm sets for a freed register is cleared when that
  register is allocated again. A non-speculative wakeup takes the bus ahead
  of a speculative one, and a load that loses the bus is woken when its data
  is written.
- The ordering search of the load/store unit compares the address of a store
  in the cycle after its address stage, of a load in its search stage or of
  an accepted atomic with every load-queue entry and registers the hit
  vector. The oldest
  hit, the mark and the load-wait training are taken from the registered
  vector in the next cycle. ``mark_pending[t]`` leaves a flop that is set
  from the cycle in which a hit vector of thread ``t`` is registered until
  the mark has been written, so a load that the search finds while it is at
  the head does not retire before its mark.
- ``sq_drained``, ``idle``, the store views and the load and store queues'
  allocation indices are registered from the next state of the store queue,
  the request ids and the queue rings. Both store views step to the next entry
  when a store retires.
- The issue queue registers the head check of head-only micro-ops. Such a
  micro-op can be selected from the cycle after the first one in which it is
  at the reorder-buffer head and, for a memory access, its thread's store
  queue is drained.
- Only port 0 of queues A and B drives the delayed wakeup bus, from the
  execute stage of a confirmed consumer or of a CSR instruction. A consumer that the broadcast of that cycle kills
  wakes nothing, and one whose payload failed the parity check in register
  read never reaches execute.
- The divider has a fixed latency: its result is on the writeback bus 66
  cycles after its execute stage (34 for the W forms), and its wakeup comes
  three cycles before. The multiplier is held back only in the cycle whose
  result would collide with the divider's. The divider registers its operands
  in execute and takes their magnitudes and the first quotient bit in the
  next cycle. After that it does one subtraction per cycle. The remainder and
  quotient less one are kept beside them, so a negative result is the
  inverse of a register, and the writeback register is loaded through
  multiplexers whose selects are registers.
- The execute stage registers come from flops in the bypass. A flush or
  release that arrives while a micro-op is in execute is applied by the
  execution unit. The ALU, the multiply and divide unit and the load/store
  writeback gate their completion and resolution with the broadcast of that cycle,
  but not their register write, which keeps the kill off the bypass path.
  The register of a killed micro-op is free, and only micro-ops that the
  same broadcast kills read it.
- ``performed_pending`` is set from the cycle after the request of an AMO,
  SC or device access enters the port register until the access retires. The reorder
  buffer takes no interrupt while an incomplete AMO is at its head, and none
  for a thread whose ``performing_i`` is set.
- ``performing_i`` does not leave a flop. The load/store unit decides it
  from the data port's ready input and the load of its port register. The
  reorder buffer holds an interrupt on it, and on a flush broadcast that
  writes the thread's architectural PC, without feeding either into the
  thread choice, whose path from ``performed_pending_i`` to ``err_o`` is the
  unit's worst. Both gate only the trap request of an interrupt that retires
  nothing, so neither reaches ``retire_o`` or ``err_o``. The path that they
  add ends at ``trap_req_o`` and ``tflush_req_o``, which the CSR unit's trap
  state and the flush arbiter register, and at the reorder buffer's
  architectural PC and stop registers.
- ``fence``, ``fence.i``, every CSR instruction and every AMO, LR and SC
  retire with a refetch of the next instruction, whether or not ``aq`` is set,
  unless an interrupt is taken in its place or a recovery kept the access.
- The reorder buffer retires a head-only instruction alone in slot 0 of its
  group. After a flush request or an error, a thread retires nothing until
  the flush arrives.
- No input of the retire stage reaches the ``_cm1`` read. The read pointer
  follows a guess of the thread choice made from registered state and from
  ``irq_pending_i``, ``irq_block_i``, ``performed_pending_i``,
  ``retire_stop_i``, ``wfi_wake_i``, ``sq_drained_i`` and ``wfi_legal_i`` of
  the cycle before. A change of one of them can therefore cost one bubble.
  These inputs and ``mark_pending_i`` still decide retirement in the cycle
  they arrive, which is why they must leave flops. ``store_view_i`` decides
  retirement one cycle later, through the registered store outcomes.
- The reorder buffer steers dispatch slot ``k`` to the bank ``k`` places after
  the bank of its registered tail. Slot ``k`` of a dispatch group must
  therefore take ``rob_alloc_idx[t][k]`` of the group's thread, whether or
  not the slots before it are valid.
- The reorder buffer restarts its pointers in the cycle in which ``cfg_i``
  changes, but takes the pair mode and the owners of its entries from the
  configuration of the cycle before. The configuration must therefore change
  only while the buffer is empty, as the mode switch ensures.
- ``minstret`` adds the retirements of a cycle at the following clock edge.
  A CSR read and a context copy add the count still pending, so software
  sees a retirement in the cycle after it.
- ``mcycle`` and ``minstret`` are each kept in eight 8-bit parts. A register
  per part records that every part between it and the low part is all ones,
  so a carry out of the low part reaches the right parts at the same edge
  and every read is exact. Context 0 exports the cycle count it reaches at
  the edge, and a copy into context 1 takes it as it is. The three APB event
  counters are split into 8-bit parts in the same way, and saturate on a
  carry out of their top part.
- Each CSR context registers the synchronized interrupt lines as ``mip``.
  ``irq_pending``, ``irq_cause``, ``wfi_wake`` and ``wfi_legal`` leave flops
  that are loaded from the next values of ``mip``, ``mie``, ``mstatus.MIE``,
  ``mstatus.TW`` and the privilege, so they always agree with the registers
  a CSR read returns. A retired write that clears ``mstatus.MIE`` or a bit of
  ``mie`` removes the interrupt from the cycle in which the register changes. An interrupt line
  reaches ``mip`` and the reorder buffer one cycle after its synchronizer.
- The redundancy controller decides a recovery flush in the cycle after the
  error report arrives, two cycles after the detection, and stops retirement
  in that cycle. The flush is broadcast one cycle later, in the same cycle as
  its registered fault event pulse.
- Error reports are registered in each unit, so they arrive one cycle after
  the detection. Rename registers the lookup results of rename 2 and the
  retirement's free-list checks before it picks the error to report, so its
  reports arrive two cycles after the detection. The micro-op with the bad
  register is held at dispatch in the cycle after rename 2, as before, and
  retirement is held from the cycle after the report, before any younger
  micro-op can retire.
