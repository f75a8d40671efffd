Interface
=========

This chapter specifies what is seen at the ports and registers of
``bsm_core``, fully enough to verify the core from them. Types and encodings
named here are defined in ``bsm_pkg``.

Clock and reset
---------------

The core has one clock, ``clk_i``, and one asynchronous active-low reset,
``rst_ni``, which the SoC must release synchronously to ``clk_i``. The APB
slave runs on ``clk_i``. While ``rst_ni`` is low, no port accepts or starts a
transfer: ``ifetch_req_valid_o``, ``dmem_req_valid_o``, ``pready_o``,
``pslverr_o``, ``fault_event_valid_o`` and ``fault_fatal_o`` are low,
``fault_fatal_n_o`` is high and ``mode_redundant_o`` is low. The first fetch
request may appear in the first cycle after reset ends, and the APB slave
accepts an access from that cycle on.

After reset both threads run in split mode, in M mode, from their boot
addresses. The values of the architectural registers ``x1`` to ``x31`` after
reset are not defined, so software must write a register before it reads it.

Ports
-----

=========================  =====  =====  ==========================================
Port                       Dir    Width  Description
=========================  =====  =====  ==========================================
``clk_i``                  in     1      Core clock
``rst_ni``                 in     1      Asynchronous reset, active low
``ifetch_req_valid_o``     out    1      Fetch request valid
``ifetch_req_ready_i``     in     1      Fetch request accepted
``ifetch_req_addr_o``      out    64     Fetch address, 16-byte aligned
``ifetch_req_id_o``        out    4      Request identifier: thread, slot
``ifetch_rsp_valid_i``     in     1      Fetch response valid
``ifetch_rsp_id_i``        in     4      Identifier of the answered request
``ifetch_rsp_data_i``      in     128    Four instructions, lowest address in bits
                                         31:0
``ifetch_rsp_error_i``     in     1      Fetch access error
``dmem_req_valid_o``       out    1      Data request valid
``dmem_req_ready_i``       in     1      Data request accepted
``dmem_req_id_o``          out    3      Request identifier
``dmem_req_op_o``          out    3      ``dmem_op_e``: load, store, AMO, LR, SC
``dmem_req_amo_o``         out    5      ``amo_op_e`` of an AMO
``dmem_req_hart_o``        out    1      Issuing hart
``dmem_req_device_o``      out    1      Access to the device region
``dmem_req_addr_o``        out    64     Byte address
``dmem_req_size_o``        out    2      ``mem_size_e``: 1, 2, 4 or 8 bytes
``dmem_req_wdata_o``       out    64     Store or AMO data, lane-aligned
``dmem_req_strb_o``        out    8      Byte strobes, lane-aligned
``dmem_rsp_valid_i``       in     1      Data response valid
``dmem_rsp_id_i``          in     3      Identifier of the answered request
``dmem_rsp_rdata_i``       in     64     Load data, lane-aligned
``dmem_rsp_error_i``       in     1      Data access error
``irq_timer_i``            in     2      Timer interrupt per thread, level
``irq_software_i``         in     2      Software interrupt per thread, level
``irq_external_i``         in     2      External interrupt per thread, level
``boot_addr_i``            in     2x64   Boot address per thread
``fault_fatal_o``          out    1      Fatal fault, latched until reset
``fault_fatal_n_o``        out    1      Complement of ``fault_fatal_o``
``fault_event_valid_o``    out    1      One-cycle event pulse
``fault_event_class_o``    out    2      ``event_class_e`` of the event
``mode_redundant_o``       out    1      Redundant mode in effect
``psel_i`` to ``pprot_i``  in     \-     APB4 request
``prdata_o``               out    32     APB read data
``pready_o``               out    1      APB ready
``pslverr_o``              out    1      APB error
=========================  =====  =====  ==========================================

The outputs below leave a register with no logic between the flop and the
port, except where the table says otherwise. You can therefore budget the
whole cycle for the logic that receives them, apart from the exceptions.

=========================  ===========  ==============================================
Output                     From a flop  Source
=========================  ===========  ==============================================
``dmem_req_*`` (all ten)   Yes          Data port register of the load/store unit
``fault_fatal_o``          Yes          Fatal stop register
``fault_fatal_n_o``        Yes          Fatal stop register
``fault_event_valid_o``    Yes          Event register
``fault_event_class_o``    Yes          Event register
``mode_redundant_o``       Yes          Mode register of the switch sequencer
``ifetch_req_valid_o``     Yes          Fetch request register
``ifetch_req_addr_o``      Yes          Fetch request register
``ifetch_req_id_o``        Yes          Fetch request register
``pready_o``               Yes          APB answer register, set in the setup phase
``pslverr_o``              Yes          APB answer register, set in the setup phase
``prdata_o``               No           Register selected by ``paddr_i`` in the access
                                        phase, as APB provides
=========================  ===========  ==============================================

Instruction fetch
-----------------

A request is transferred in a cycle in which ``ifetch_req_valid_o`` and
``ifetch_req_ready_i`` are both high. The three request outputs leave the
fetch request register, and the core holds them stable until the request is
accepted, also when a flush or redirect kills the request while it waits.
Every accepted request gets exactly one response, marked by
``ifetch_rsp_valid_i`` for one cycle and carrying the request's identifier on
``ifetch_rsp_id_i``. A response may come one cycle after acceptance at the
earliest and must come within 46 cycles of acceptance, the longest miss of
the fetch memory. Responses may return in any order. The core accepts a
response in every cycle.

The identifier (``IFETCH_ID_W`` = 4 bits) holds the thread in bit 3 and a
slot in bits 2:0 (``IFETCH_SLOT_W`` = 3). Slots 0 to 3 carry sequential
fetch. Slots 4 and 5 are the thread's restart identifiers. Slot 4 is taken
only by the first request of a thread after a thread flush or recovery flush
of that thread, and slot 5 only by the first request after a recovery flush
while slot 4 is still outstanding. Slots 6 and 7 are never sent. The first
request after a branch kill or a predecode redirect takes a sequential slot.
The core sends an identifier again only after its response has arrived, so
the limits below follow.

=====================================  =====
Requests outstanding                   Limit
=====================================  =====
Sequential fetch of one thread         4
Restarts of one thread (slots 4, 5)    2
One thread                             6
Both threads                           12
=====================================  =====

Because each thread has its own slots, a miss of one thread never stops
the other thread's fetch, and a restart after a thread or recovery flush
never waits for the response of a request that the flush killed. The restart
request is loaded into the request register in the cycle of the flush
broadcast and is valid on the port in the next cycle. It waits only behind a
stalled request already in the register and, for one cycle, behind the
restart of the other thread. When slot 4 still waits for the response of an
earlier restart, a recovery's restart takes slot 5, and a thread flush's
restart takes a free sequential slot. The specification (Restart
identifiers) shows why slot 5 is always free at a recovery.

A request can be killed after it is loaded, by a flush or by a redirect of
its own thread, and a guessed request (see the specification, Front end) is
killed when the prediction of the block before it exits taken. The memory
must still answer a killed request. The core discards that response by its
identifier and writes nothing of it to the fetch queue.

A response with ``ifetch_rsp_error_i`` set gives an instruction access
fault on each instruction of the block that the core executes.

A reset clears every slot, so the core expects no response to a request
sent before the reset. The fetch memory must be reset with the core and
drop its outstanding requests. A response whose identifier is not
outstanding is a protocol error, and the behaviour of the core after it is
not defined.

Data port
---------

A request is transferred in a cycle in which ``dmem_req_valid_o`` and
``dmem_req_ready_i`` are both high. A request that has not been accepted may
change or be withdrawn in the next cycle, so the memory system must sample
the fields only in the cycle of acceptance. A load or LR that a flush removes
while it is offered may still be accepted, and the core then discards its
response by its identifier.
Every request gets exactly one response, identified by ``dmem_rsp_id_i``, in
any order. The core accepts a response in every cycle and never reuses an
identifier until its response has arrived, so at most eight requests are
outstanding. This also holds after a fatal stop. A response that arrives once
``fault_fatal_o`` is high is accepted and then discarded: it changes no
architectural state and raises no report, even when it carries an error for a
store. A hit must respond exactly three cycles after acceptance (the core
times its load wakeup to it). Any later response is treated as a miss. No
response may come earlier, not even one for an access that joins a miss
already in progress.

Data is lane-aligned: byte ``i`` of ``dmem_req_wdata_o``,
``dmem_req_strb_o`` and ``dmem_rsp_rdata_i`` belongs to address
``(addr & ~7) + i``. A load response carries the whole doubleword. Accesses
are naturally aligned, because the core raises a misaligned exception
otherwise.

======  ===============================================  ======================
Op      Memory action                                    Response data
======  ===============================================  ======================
LOAD    Read                                             Doubleword
STORE   Write the strobed bytes                          Not used
AMO     Read, apply ``dmem_req_amo_o`` with the strobed  Old value
        bytes of ``wdata``, write
LR      Read, set the hart's reservation on the          Doubleword
        doubleword
SC      Write if the hart holds a reservation on the     0 on success, 1 on
        doubleword, then clear the reservation           failure, in bits 63:0
                                                         whatever the address
======  ===============================================  ======================

An SC status is not data of an address, so it is not lane-aligned. The core
takes any nonzero status as a failure.

Requests that meet on one address take effect in the order of acceptance: a
load accepted after a store to the same bytes returns the stored data,
whatever the order of their responses. The memory system keeps one
reservation per hart and clears it when another hart or another master
writes to the reserved doubleword. The core keeps a reservation of its own
as well, cleared by every flush, trap and mode switch and by a store of the
other thread to the doubleword, and fails an SC without a request when its
own reservation is gone.

Requests to the device region (``DEV_BASE`` and ``DEV_MASK``) carry
``dmem_req_device_o``. They are sent only for instructions that will retire,
once per access, and in program order with the other accesses of their
thread. An AMO, SC or device access is sent only when it is the oldest
instruction of its thread and every older store of the thread has been
accepted. Stores leave after retirement, in program order per thread. An
AMO, LR or SC to the device region is sent with ``dmem_req_device_o``, and
the device is expected to answer it with an error.

In redundant mode the two copies of the program share the port as shown
below. An access that is sent once goes out only after both copies have
reached it, and a store only after both copies have retired it.

==============================  ==================  ======================
Access                          Requests per pair   ``dmem_req_hart_o``
==============================  ==================  ======================
Load outside the device region  Two, one per copy   Thread of the copy
Store                           One                 0
AMO, LR, SC                     One                 0
Device load or store            One                 0
==============================  ==================  ======================

The memory system therefore sees every ordinary load twice, usually a few
cycles apart. Memory written by another master between the two loads makes
the copies diverge, and the replay that follows reads it again.

During a mode switch, from the cycle after the access phase of the accepted
``MODE`` write until the configuration changes, no new AMO, SC or device
request is sent, and in redundant mode no LR either. The exception is a
wait for a recovery, in which they are sent as usual. A request that was
already offered in the first cycle of the switch stays offered, with the same
operation, hart and address, until it is accepted. Loads and committed stores are sent as usual throughout.

An error response to a load, LR, AMO or SC gives a precise access fault on
that instruction. A store's error response arrives after the store has
retired, so it is reported as an event of class ``EVENT_STORE_ERROR`` with
the address in ``STORE_ERR_LO`` and ``STORE_ERR_HI``.

A reset clears every identifier, so the data memory must be reset with the
core and drop its outstanding requests.

Interrupts
----------

Each interrupt input is synchronized by two flops before it is seen in
``mip``, so it may come from another clock domain. Inputs are level
sensitive: software must clear the source. An interrupt is taken at an
instruction boundary when it is pending in ``mip``, enabled in ``mie`` and
globally enabled (``mstatus.MIE`` in M mode, always in U mode). External has
priority over software, and software over timer. No interrupt is taken from
the cycle in which an AMO, SC or device access of the thread (or an LR of a
redundant pair) is performed, when its request enters the data port's
register, until the access retires.

An interrupt that is pending in ``mip`` and enabled is taken within 64 cycles
of the cycle in which it appears in ``mip``, except while a mode switch or a
fatal stop holds interrupts. The bound covers a 30-cycle data miss of an
AMO, SC or device access. In redundant mode the pair takes an interrupt on
thread 0's lines, both copies at the same instruction. A mode switch holds
interrupts from the cycle after the access phase of its ``MODE`` write, in
which ``STATUS`` bit 2 is set, until bit 2 clears, except while it waits for a
recovery (see the specification, Recovery during a switch). An interrupt that
is pending then is taken after the switch by the thread or pair that owns it
in the new configuration.

Fault report
------------

``fault_fatal_o`` rises, and ``fault_fatal_n_o`` falls, in the cycle in which
the core stops after a fatal fault, three cycles after the detection in the
unit that found it. The same applies when the replay limit is reached, counted
from the detection of the third divergence. Both hold until reset, which is the
only way to clear them. From the cycle after the stop is decided, no committed
store of either thread is released to the data port. A store that was already
offered on the port in the cycle of the decision may still be accepted then. ``STATUS`` bit
3 and ``FATAL_CAUSE`` show the stop.

Every other observable detection raises ``fault_event_valid_o`` for exactly one
cycle with its class. Nothing needs to acknowledge it, and the class output
keeps its last value between pulses.

==================  ==========================================  ====================================
Class               Raised for                                  Pulse after the detection
==================  ==========================================  ====================================
``CORRECTED``       A map-table entry corrected in line         2 cycles
``RECOVERY``        A recovery flush after a detected error     3 cycles
``REPLAY``          A recovery flush after a divergence of the  As ``RECOVERY``
                    redundant pair
``STORE_ERROR``     An error response to a retired store        2 cycles after the response
==================  ==========================================  ====================================

Errors that rename detects (map entries, free lists and allocated bits) reach
the controller one cycle later than those of the other units, so their fatal
stop, ``CORRECTED`` and ``RECOVERY`` pulses come one cycle later than the
figures above.

A recovery restarts fetch after its ``RECOVERY`` or ``REPLAY`` pulse. Unless
a stalled request holds the fetch request register, the first restart request
is valid on the fetch port one cycle after the pulse, and that of the other
running thread two cycles after it.

When two events meet in one cycle, the pulse carries the later class in the
table and both are counted in the counter registers. When several errors are
reported in one cycle, ``ERR_SYNDROME`` keeps the most severe (fatal, then
recovery, then store error, then corrected). A completed mode switch raises no
event. You can follow a switch through ``STATUS`` bit 2 and
``mode_redundant_o``.

APB registers
-------------

The APB slave has no wait states: ``pready_o`` is high in every access phase
that follows a setup phase. The slave decides ``pready_o``, ``pslverr_o`` and
whether a write takes effect in the setup phase, from the request and from
the state of that cycle, and drives them from flops in the access phase.
While ``rst_ni`` is low it answers nothing. A transfer that is held in its
access phase across reset is answered in the second cycle after reset, with
``pslverr_o`` high, because the core it addressed has been reset since its
setup phase. Reads are allowed at every protection level. A write
takes effect only when ``pprot_i`` bit 0 (privileged) is set. Bits 1 and 2 of
``pprot_i`` are ignored. ``pstrb_i`` selects the bytes written, and a byte
whose strobe is low keeps the value that the register reads.

``pslverr_o`` is raised with ``pready_o`` in the cases below. A failed access
changes nothing, and a failed read returns 0.

=========================================================  ==============
Case                                                       Access
=========================================================  ==============
Address that is not exactly one of the words below,        Read or write
an unaligned address included
Write to a read-only register                              Write
Write with ``pprot_i`` bit 0 low                           Write
``MODE`` write while a switch runs (``STATUS`` bit 2 set)  Write
``MODE`` write after a fatal stop                          Write
``MODE`` write that asks for the configuration in effect,  Write
after the byte strobes are applied
Transfer held in its access phase across reset             Read or write
=========================================================  ==============

An accepted write takes effect at the end of its access phase, so a read in
a later access phase returns the new value. An error report sets its
``ERR_STATUS`` bit at the end of the cycle in which it reaches the redundancy
controller. Reads show the bit from the cycle of the ``CORRECTED`` or
``STORE_ERROR`` pulse on (for a store error, two cycles after the response),
and from the cycle before the ``RECOVERY`` or ``REPLAY`` pulse or before
``fault_fatal_o`` rises. A report and a write therefore meet in one cycle
when the write's access phase is the cycle before the bit first reads set.
When an error report and a write that clears its ``ERR_STATUS`` bit meet in
one cycle, the bit stays set. A counter read whose access phase is the cycle
after the pulse of its event, or later, returns the count with that event.
The counters hold at their largest value.

=======  ==================  ======  ===============  ====================================
Offset   Name                Access  Reset            Content
=======  ==================  ======  ===============  ====================================
0x000    ``ID``              RO      0x4253_4D01      Block identification
0x004    ``MODE``            RW      0x2              Requested configuration: bit 0
                                                      redundant, bit 1 thread 1 runs
0x008    ``STATUS``          RO      0x12             Bit 0 redundant, bit 1 thread 1
                                                      runs, bit 2 switch in progress,
                                                      bit 3 fatal, bit 4 rebuild busy.
                                                      The rebuild that follows reset
                                                      keeps bit 4 set for 190 cycles,
                                                      and ``STATUS`` then reads 0x2
0x00C    ``ERR_STATUS``      W1C     0                Bit k set when an error of
                                                      ``err_kind_e`` k was reported
0x010    ``ERR_SYNDROME``    RO      0                Most severe error of the last
                                                      report: bits 15:0 syndrome, bits
                                                      19:16 kind, bit 20 thread, bit 31
                                                      valid
0x014    ``FATAL_CAUSE``     RO      0                Bits 3:0 kind, bit 4 thread, bit
                                                      5 set for the replay limit
0x018    ``FATAL_PC_LO``     RO      0                Architectural PC of the thread at
                                                      the fatal stop, bits 31:0
0x01C    ``FATAL_PC_HI``     RO      0                The same, bits 63:32
0x020    ``CNT_CORRECTED``   RO      0                Corrected map entries, saturating
0x024    ``CNT_RECOVERY``    RO      0                Recovery flushes after a detected
                                                      error, saturating. Replays count
                                                      in ``CNT_REPLAY`` only
0x028    ``CNT_REPLAY``      RO      0                Replays after divergence,
                                                      saturating
0x02C    ``WATCHDOG``        RW      16384            Bits 19:0 retirement watchdog
                                                      limit in cycles, 0 disables it
0x030    ``DEV_BASE_LO``     RW      0x1000_0000      Device region base, bits 31:0
0x034    ``DEV_BASE_HI``     RW      0                Device region base, bits 63:32
0x038    ``DEV_MASK_LO``     RW      0xFFFF_F000      Device region mask, bits 31:0
0x03C    ``DEV_MASK_HI``     RW      0xFFFF_FFFF      Device region mask, bits 63:32
0x040    ``T1_VECTOR_LO``    RW      0x8000_0000      Thread 1 start address, bits 31:0
0x044    ``T1_VECTOR_HI``    RW      0                Thread 1 start address, bits 63:32
0x048    ``STORE_ERR_LO``    RO      0                Address of the last store error
0x04C    ``STORE_ERR_HI``    RO      0                Address of the last store error
=======  ==================  ======  ===============  ====================================

Bits that the table does not name read 0, and writes to them are ignored.

An address is in the device region when ``(addr & DEV_MASK) == (DEV_BASE &
DEV_MASK)``. A write to ``DEV_BASE`` or ``DEV_MASK`` takes effect for accesses
that generate their address from the next cycle on. An access already in the
load or store queue keeps the attribute it was given, so you should change
the region only while the core runs no code that accesses it.

An accepted write to ``MODE`` starts a switch to the configuration it asks
for. Bit 0 set asks for redundant mode whatever bit 1 holds. Otherwise bit 1
set asks for split mode with both threads, and bit 1 clear for split mode with
thread 1 parked. ``MODE`` then reads the requested configuration (0x3, 0x2 or
0x0), while ``STATUS`` bits 1:0 show the one in effect until the switch
completes. The switch itself is specified in :doc:`specification`. You should
poll ``STATUS`` until bit 2 clears before you write ``MODE`` again. If a fatal
stop ends a switch, ``MODE`` reads the configuration in effect again.
``mode_redundant_o`` changes in exactly one cycle per switch, the cycle in which
the new configuration takes effect.

The C header ``sw/bsm_regs.h`` gives the same offsets and fields for software.
