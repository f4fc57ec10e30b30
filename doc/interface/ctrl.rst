Control unit
============

The control unit (``gj_ctrl``) holds the APB4 register map, decides at EX2
whether each thread's bundle commits, keeps every thread's architectural PC
and committed loop copy, and runs the threads: start, halt, resume,
single-step, soft reset, interrupts, semaphores and the barrier. The C header
``sw/gj_dsp_regs.h`` gives every address and field below, and the unit
testbench reads its values from the header, so a mismatch fails ``make test``.

======================= ==============================================================
Module                  Contents
======================= ==============================================================
``gj_ctrl``             the unit's ports, commit of each thread, ``crw`` and MFCR reads
``gj_ctrl_apb``         APB4 access, address decode, thread registers, regions, reads
``gj_ctrl_thread``      one thread's commit records, run control and interrupts
``gj_ctrl_debug``       register access while halted
``gj_ctrl_events``      interrupt edges, EVENT_CAUSE and SYS_CAUSE
``gj_ctrl_sync``        semaphores, the barrier and the sleep of a withdrawn bundle
``gj_ctrl_perf``        performance counters
``gj_ctrl_pkg``         register addresses and field values
======================= ==============================================================

APB access
----------

Every access takes one wait state: ``PREADY`` is asserted in the second cycle
of the access phase, with ``PRDATA`` and ``PSLVERR``. ``PSLVERR`` is asserted
for an undefined address, for a write whose ``PSTRB`` is not all ones (the
write is then dropped), and for a DMA window access that the DMA refuses.
Writes to read-only registers are ignored without an error. ``PPROT`` is not
checked.

The unit takes ``PADDR``, ``PWRITE``, ``PWDATA`` and ``PSTRB`` in the setup
phase and decodes the access from that copy, because the bus inputs arrive
late in the cycle. It relies on the APB rule that the access phase always
follows the setup phase with the same request, and an assertion checks it. A
transfer whose setup phase falls in the reset is taken in its first access
cycle after the reset instead, and takes one more wait state.

Global registers
----------------

================ ================ ====== =============================================================
Address          Name             Access Contents
================ ================ ====== =============================================================
0x0000           ID               R      bits 7:0 threads, 15:8 vector bits / 64, 31:16 0x474a
0x0004           SEM_FLAGS        R      one bit per semaphore, 1 = taken
0x0010           PERF_CTRL        W      bit 0 writes 1 to clear every counter
0x0014           CYCLE_LO         R      cycle counter, bits 31:0
0x0018           CYCLE_HI         R      cycle counter, bits 63:32
0x001c           DMA_BEATS        R      AXI read and write data beats of the DMA
0x0020           ISSUE_STALL      R      cycles in which a ready bundle was held back for lack of replay credits
0x0024           REPLAYS          R      replayed accesses (kept in the LSU)
0x0028           WAIT_SHORT       R      replays in the short wait bin (LSU)
0x002c           WAIT_MID         R      replays in the middle wait bin (LSU)
0x0030           WAIT_LONG        R      replays in the long wait bin (LSU)
0x0034           WAIT_MAX         R      longest replay wait (LSU)
0x0038           BANK_CONFLICTS   R      bank conflicts (LSU)
0x0100 + 4n      SEMn (n 0-15)    R/W    read returns the flag and then takes it, write sets it to bit 0
0x1000 + 0x400 t                  \-     thread t block, below
0x8000           DMA window       R/W    forwarded to the DMA with address bits 11:0
================ ================ ====== =============================================================

Performance counters
--------------------

The block reset sets every counter to zero: CYCLE, DMA_BEATS, ISSUE_STALL,
the per-thread counters and the LSU's REPLAYS, WAIT_SHORT, WAIT_MID,
WAIT_LONG, WAIT_MAX and BANK_CONFLICTS. CYCLE then counts the rising clock
edges at which the reset is not asserted, so it reads 1 after the first of
them. A thread's soft reset does not touch the counters. The 32-bit
counters wrap, and CYCLE is 64 bits wide with no wrap in practice. Read
CYCLE_HI, CYCLE_LO and CYCLE_HI again, and repeat when the two CYCLE_HI
values differ.

Writing PERF_CTRL with bit 0 set clears every counter, the LSU's included.
Call the cycle in which ``PREADY`` is asserted for that write the clearing
cycle C. Every counter holds zero in cycle C + 1 and then counts on as
follows:

- CYCLE holds 0 in cycle C + 1 and 1 in cycle C + 2, so a read that follows
  the clear directly returns 1.
- DMA_BEATS counts every data beat of the DMA's AXI manager, on the read data
  and the write data channel, that completes in cycle C or later, up to two a
  cycle. A beat is
  added at the end of the cycle after it, so the value that a read samples in
  cycle R covers the beats of cycles C to R - 2. The beats of cycle C - 1 and
  earlier are not counted, even while the DMA keeps moving data across the
  clear.
- ISSUE_STALL and the per-thread counters count the scheduler's events of
  cycle C and later in the same way.
- The LSU registers its events before counting them. REPLAYS and
  BANK_CONFLICTS count the entries taken and conflicts of cycle C and later,
  as ISSUE_STALL does. The wait bins and WAIT_MAX take one more cycle and
  count the replays that complete in cycle C - 1 or later.

A read returns the value that the register holds in the first cycle of its
access phase (the cycle after the setup phase).

Replay wait histogram
~~~~~~~~~~~~~~~~~~~~~

The wait of a replayed access is the number of cycles from its EX2 cycle to
the grant of its last line, so the shortest wait is 1. Each replay is counted
in REPLAYS when it takes an entry and in one wait bin when it completes.
Once the replay buffers are empty, the three bins add up to REPLAYS, unless a
clear fell while replays were in flight.

============ ==============
Register     Waits counted
============ ==============
WAIT_SHORT   1 to 3 cycles
WAIT_MID     4 to 12 cycles
WAIT_LONG    13 cycles or more
WAIT_MAX     the longest wait
============ ==============

The bins resolve a percentile to one of three ranges. With N = WAIT_SHORT +
WAIT_MID + WAIT_LONG, the 99th percentile wait is at most 3 cycles when
WAIT_SHORT is at least 0.99 N, between 4 and 12 cycles when only WAIT_SHORT +
WAIT_MID is, and otherwise between 13 cycles and WAIT_MAX. Compare in
integers (100 * WAIT_SHORT >= 99 * N) to avoid rounding. The replay target of
the specification (99th percentile within 3 cycles, every replay within 12)
holds exactly when 100 * WAIT_SHORT >= 99 * N and WAIT_MAX <= 12.

Thread registers
----------------

Offsets are from ``0x1000 + 0x400 * t``. A thread block past the build's
thread count is undefined.

============== ================ ====== =========== ========================================================
Offset         Name             Access Reset       Contents
============== ================ ====== =========== ========================================================
0x000          START_PC         R/W    0           PC used by the start command and by soft reset
0x004          RUN_CTRL         W      \-          bit 0 start, 1 halt, 2 resume, 3 step, 4 soft reset
0x008          STATUS           R      0           bits 1:0 state, 3 interrupts enabled, 6:4 fault cause, 10:8 halt reason
0x00c          FAULT_PC         R      0           PC of the bundle that faulted or hit a breakpoint
0x010          PC               R/W    0           architectural PC, the next bundle to commit
0x014          IRQ_ENABLE       R/W    0           one enable per interrupt line (IMASK)
0x018          IRQ_PENDING      R/W1C  0           pending lines of the thread
0x01c          VECTOR_BASE      R/W    0           interrupt vector base
0x020          EVENT_CAUSE      R/W1C  0           bits set by EVENT
0x024          EVENT_ENABLE     R/W    0           enables of EVENT_CAUSE onto ``event_o``
0x028          SYS_CAUSE        R/W1C  0           bit 0 thread halted by itself, bits 15:8 DMA channel events
0x02c          SYS_ENABLE       R/W    0           enables of SYS_CAUSE onto ``event_o``
0x030          ISSUE_SHARE      R/W    0           minimum bundles per 256-cycle window, bits 7:0
0x034          WAIT_BOUND       R/W    16          wait bound in cycles, bits 7:0
0x040          PERF_BUNDLES     R      0           issued bundles
0x044          PERF_OPS         R      0           issued operations
0x048          PERF_SB_STALL    R      0           scoreboard stall cycles
0x04c          PERF_CREDIT      R      0           replay credit stall cycles
0x060          DBG_ADDR         R/W    0           bits 4:0 register index, 10:8 class, 21:16 word
0x064          DBG_DATA         R/W    0           data to write, or data of the last completed read
0x068          DBG_CTRL         R/W    0           write: bit 0 read start, 1 write start; read: bit 2 done, 3 busy
0x080 + 16 r   REGIONr_BASE     R/W    see below   first byte of region r, low bits read as zero
0x084 + 16 r   REGIONr_LIMIT    R/W    see below   last byte of region r, low bits read as one
0x088 + 16 r   REGIONr_CTRL     R/W    see below   bit 0 enable, 1 read, 2 write, 3 execute
0x100 + 8 b    BREAKb_PC        R/W    0           breakpoint PC
0x104 + 8 b    BREAKb_CTRL      R/W    0           bit 0 enable
============== ================ ====== =========== ========================================================

Region 0 resets to base 0, limit 0xffffffff and control 0xf, so programs run
out of reset. Regions 1 to 7 reset to base 0, limit 0x3f (0x1f in the small
build) and control 0, so they are disabled.

Protection regions
------------------

A region covers whole lines. A line is 64 bytes in the large build and 32
bytes in the small build, as in the data memory. The low bits of
REGIONr_BASE (bits 5:0 in the large build, 4:0 in the small) are read-only
zero, and the same bits of REGIONr_LIMIT are read-only one. A write stores
only the upper bits, so the region runs from the first byte of the line that
holds the written base to the last byte of the line that holds the written
limit. For example, in the large build, a base write of 0x0000_1234 reads
back as 0x0000_1200 and a limit write of 0x0000_1234 reads back as
0x0000_123f. A region whose base is above its limit covers nothing.

.. table:: Region bounds

   ====== ========== ================= =====================
   Build  Line bytes REGIONr_BASE bits REGIONr_LIMIT bits
   ====== ========== ================= =====================
   Large  64         5:0 read as 0     5:0 read as 1
   Small  32         4:0 read as 0     4:0 read as 1
   ====== ========== ================= =====================

An access is permitted only when every byte of it lies in an enabled region
of the thread that grants the permission: read for a load, write for a
store, and execute for the PC of a bundle. The bytes of one access may lie in
different regions. A data access touches at most two lines, and a line is
either wholly inside or wholly outside every region, so the AGU checks the
first and the last byte and the result is the same as a check of every byte.
For example, with read and write regions [0x0000, 0x0fff] and [0x1040,
0x1fff] in the large build, a vector store at 0x0ff8 faults, because its
last byte, at 0x1037, lies in the line 0x1000 to 0x103f that neither region
covers.

``regions_o`` carries the stored values, low bits included, from the cycle in
which ``PREADY`` is asserted for the write, so every reader of the regions
sees the same line-granular bounds.

================ ===== ============================================
STATUS.state     Value Meaning
================ ===== ============================================
Halted           0     the thread issues nothing
Running          1     the thread fetches and issues
Stopping         2     the thread issues nothing and drains
Sleeping         3     a SEMTAKE, BARRIER, SEMGIVE or WAIT waits
================ ===== ============================================

================ ===== ============================================
Halt reason      Value Cause of the last halt
================ ===== ============================================
Reset            0     out of reset
Host             1     RUN_CTRL halt
Fault            2     a fault, cause in STATUS bits 6:4
Breakpoint       3     a breakpoint
Step             4     a single step ended
Halt operation   5     HALT
Soft reset       6     RUN_CTRL soft reset
================ ===== ============================================

The fault cause in STATUS bits 6:4 keeps the cause of the last fault until
the thread faults again, stops at a breakpoint (which clears it) or is soft
reset. A start, resume or step does not
clear it, so read it together with the halt reason.

Register access while halted
----------------------------

You can read and write every architectural register of a halted thread
through its thread block: the scalar, predicate, address and modifier
registers, the vector registers, the accumulators, the control registers
that MFCR and MTCR reach, and the PC. Select the register in DBG_ADDR, then
write DBG_CTRL with bit 0 set to read it or with bit 1 set to write it with
the value in DBG_DATA. When DBG_CTRL bit 2 (done) reads as one, a read has
placed the value in DBG_DATA and a write has reached the register. Starting
an access clears done. The PC is not a class. It is read and written
directly at offset 0x010.

================ ======= ========================================================
DBG_ADDR field   Bits    Contents
================ ======= ========================================================
INDEX            4:0     register number within the class
CLASS            10:8    register class, below
WORD             21:16   32-bit word of a vector register or accumulator
================ ======= ========================================================

The other bits of DBG_ADDR read as zero and are ignored on write. WORD is
ignored for the classes whose registers are 32 bits wide or less, and reads
back as written.

=========== ===== ============ ===================== =========================================
Class       Value INDEX        WORD                  Registers
=========== ===== ============ ===================== =========================================
Scalar      0     0 to 31      ignored               R0 to R31
Predicate   1     0 to 7       ignored               P0 to P7 (bit 0 of DBG_DATA)
Address     2     0 to 7       ignored               A0 to A7
Modifier    3     0 to 7       ignored               M0 to M7
Vector      4     0 to 15      0 to 15 (small 0-7)   V0 to V15, one 32-bit word per access
Accumulator 5     0 to 7       0 to 63 (small 0-31)  ACC0 to ACC7, one half lane per access
Control     6     CR number    ignored               STATUS to GOLDX2, table below
=========== ===== ============ ===================== =========================================

Class 7 is undefined. A vector register is 512 bits in the large build and
256 bits in the small build, so it takes 16 or 8 words. Word w holds bits
32w+31 to 32w, which are lane 2w in bits 15:0 and lane 2w+1 in bits 31:16,
with lane 0 at the lowest address of a vector load. An accumulator has one
40-bit value per lane (32 lanes in the large build, 16 in the small). Word
2l holds bits 31:0 of lane l, and word 2l+1 holds bits 39:32 of lane l in
DBG_DATA bits 7:0. Bits 31:8 of an odd word read as zero and are ignored on
write. A write changes only the word it names.

The control class uses the control register number of the instruction set
as INDEX. Only these numbers are defined:

======= ========== ====== ==========================================================
Number  Name       Access Bits used
======= ========== ====== ==========================================================
0x00    STATUS     R/W    bit 0 sticky saturation, bit 1 interrupts enabled
0x01    EPC        R/W    bits 15:0
0x02    CAUSE      R/W    bits 4:0
0x03    IMASK      R/W    bits 31:0, the same register as IRQ_ENABLE
0x04    THREADID   R      the thread number, a write is dropped
0x05    CYCLE      R      bits 31:0 of the cycle counter, a write is dropped
0x08+3l LSl        R/W    bits 15:0, start PC of loop level l (l 0 to 2)
0x09+3l LEl        R/W    bits 15:0, end PC of loop level l
0x0a+3l LCl        R/W    bits 15:0, remaining count of loop level l
0x14    GOLDX1     R/W    bits 30:0, Gold register x1
0x15    GOLDX2     R/W    bits 30:0, Gold register x2
======= ========== ====== ==========================================================

Bits outside those used read as zero and are ignored on write. Writing LCl
makes level l active when the value is above zero and inactive when it is
zero, as MTCR does. The DMA channel registers (0x40 to 0x7f) are not thread
state and cannot be given as INDEX, and you reach them through the DMA
window.

Timing of an access
~~~~~~~~~~~~~~~~~~~

An accepted access waits until all of these hold:

- the thread's STATUS state is Halted and has been for at least four cycles,
  so that the results of bundles committed before the halt have landed;
- the thread's replay buffer is empty, because a load accepted before the
  halt can still write back after it;
- for the control class, no MTCR is in the commit stage of another thread,
  because both use the control register write broadcast;
- no RUN_CTRL write to the thread is in its access phase, because a restart
  in the same cycle would carry the old loop registers.

In the first cycle in which they hold, the access runs. A read samples the
register at the end of that cycle. A write lands at the end of the next
cycle, except that the control registers kept in the control unit (STATUS
bit 1, EPC, CAUSE, IMASK and the loops) are written at the end of the cycle
in which it runs. Done is set, and a read's value is in DBG_DATA, at the end
of the cycle after the access runs, so every write has landed when done
reads as one. DBG_CTRL bit 3 (busy) is set from the start
until done is set. For a thread that has been halted a while, done is set
three cycles after the access phase of the DBG_CTRL write, so it is normally
set by the time you can read DBG_CTRL again, but you should still poll it.

Outcomes
~~~~~~~~

=============================================== ======= =========================================
Access                                          PSLVERR Outcome
=============================================== ======= =========================================
read or write start, thread Halted, valid       no      runs as above, done set when complete
read or write start, thread not Halted          yes     nothing changes, done keeps its value
start with both bits 0 and 1 set                yes     nothing changes
start with class 7                              yes     nothing changes
start with INDEX past the class's last register yes     nothing changes
start with an undefined control register number yes     nothing changes
start with WORD past the register's last word   yes     nothing changes
start while an access of any thread is busy     yes     nothing changes
write of THREADID or CYCLE                      no      dropped, done set
read of P0                                      no      one
write of P0                                     no      dropped, done set
thread leaves Halted while its access waits     no      the access is dropped and done stays zero
write of PC, thread Halted                      no      PC takes the value at once
write of PC, thread not Halted                  yes     dropped
write of DBG_ADDR or DBG_DATA, any state        no      stored, read back as written
=============================================== ======= =========================================

Bits 31:16 of a PC write are ignored, as for START_PC. A write of IMASK and
an IRQ_ENABLE write that land in the same cycle leave the IMASK value. A read of DBG_DATA returns what was last written to it or the
value of the last completed read. A thread that is started, resumed or
stepped after a write uses the written value from its next bundle, with
these exceptions. Start and soft reset set the PC to START_PC and clear the
loop registers, so a start overrides written PC and loop values. Resume and
step continue at the PC register and pass a breakpoint at that PC once.

The commit-trace points of the testbench see scalar, predicate, address and
modifier writes like pipeline writes. Vector and accumulator writes and
control register writes do not appear in the trace.

Ports to the register files
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control unit drives one request to all register files: ``dbg_thread_o``,
``dbg_index_o``, ``dbg_word_o``, ``dbg_wdata_o`` and one write enable per
unit (``dbg_scalar_we_o``, ``dbg_agu_we_o``, ``dbg_vector_we_o``,
``dbg_acc_we_o``). Every one of them is a register output, and the write
enable is asserted in the cycle after the access runs. Each unit registers the selected register, or the
selected word of it, on every cycle, and the control unit captures the
value into DBG_DATA in the next cycle. A write of the control class is sent
on ``crw_o`` like a committed MTCR, so the vector MAC (saturation) and the
Gold generator take it without a port of their own. The control unit
writes the thread's own control registers (STATUS bit 1, EPC, CAUSE, IMASK
and the loops) in the cycle in which the access runs, one cycle before the
broadcast. The debug write ports are
left out of every operand bypass, because a halted thread has no operation
in the pipeline. Assertions in the units check that a debug write never
meets a write or an operation of the same thread.

Commit
------

The unit keeps a record of each thread's bundle in RD, EX1 and EX2, taken
from ``rd_info``. In EX2 the bundle is killed (``kill[t]``) when decode or
fetch attached a fault, when the AGU reports a memory fault for the thread
(``mfault``), when its PC matches an enabled breakpoint, or when its control
operation is withdrawn. A killed bundle writes nothing, and the thread's
records in RD and EX1 are dropped with it. While a thread is halted or
sleeping, ``kill[t]`` is also asserted for any record of it.

At commit the PC becomes the taken branch target, the RTI return PC (EPC),
the start of the innermost active loop (when the bundle's next PC equals the
loop's end PC and its count is above 1, and the count is decremented), or
the next sequential PC. A loop set-up makes its level active with the count
given, and a count of 0 continues at the end PC. Writing LCl by MTCR makes
the level active when the value is above zero.

A committed bundle with a control operation either asserts
``ctl_release[t]`` in its EX2 cycle or asserts ``redirect[t]`` in the next
cycle. Taken branches, RTI, LOOP and LOOPI, and MTCR to a loop register
redirect. HALT halts the thread and does neither, because every restart
redirects. ``run[t]`` is low in a redirect cycle.

MTCR is broadcast on ``crw`` in the cycle after it commits. STATUS bit 1,
EPC, CAUSE and IMASK are also kept here. MFCR reads ``cr_rdata`` for
``cr_rd_thread`` and ``cr_rd_num`` without a clock: STATUS (bit 0 is the
saturation flag of the vector MAC), EPC, CAUSE, IMASK, THREADID, CYCLE, the
loop registers and the Gold registers (x1 is ``gold[30:0]`` and x2 is
``gold[61:31]``). The loop registers read by MFCR include the loop step of
the thread's bundle in EX2, because a plain bundle can close a loop body in
the cycle before the MFCR reads.

Run control
-----------

You run a thread by writing RUN_CTRL in its thread block. STATUS.state tells
you where the thread is: Running while it issues, Stopping while it drains
its bundles in RD, EX1 and EX2 (and, for a soft reset, its replay buffer),
Sleeping while a withdrawn SEMTAKE, SEMGIVE, BARRIER or WAIT waits, and
Halted when it issues nothing and waits for a command.

One write acts on one command. When a write sets several of bits 4:0, only
the highest-priority bit acts, in this order: soft reset (bit 4), halt
(bit 1), step (bit 3), resume (bit 2), start (bit 0). The other bits of the
write are ignored, so resume and step together act as a step. A write of
zero does nothing, and no RUN_CTRL write asserts ``PSLVERR``.

=========== ================== =====================================================================
Command     State at the write Effect
=========== ================== =====================================================================
start       Halted             PC = START_PC, loops cleared, redirect, Running
resume      Halted             redirect to PC, Running, and a breakpoint at that PC is passed once
step        Halted             as resume, then exactly one bundle is issued and the thread halts
                               (reason step)
start,      Running, Stopping, ignored, and not kept
resume,     Sleeping
step
halt        Running            stop issue, drain RD to EX2, Halted (reason host)
halt        Stopping           kept, and decided when the drain ends (below)
halt        Sleeping           the sleeping operation is withdrawn, Halted (reason host), and the
                               PC stays at the withdrawn bundle
halt        Halted             ignored, and not kept
soft reset  Running, Stopping  stop issue, drain RD to EX2, then reset the thread (below)
soft reset  Sleeping           the sleeping operation is withdrawn, then reset the thread
soft reset  Halted             reset the thread, which stays Halted
=========== ================== =====================================================================

Each thread keeps a pending halt and a pending soft reset. A RUN_CTRL write
sets the one it names, and only taking the command clears it. No drain,
sleep or withdrawn control operation clears either of them. A pending halt
is also cleared whenever the thread reaches Halted for any other reason,
and a soft reset clears it as well. Start, resume and step are never kept.

The reset of a thread waits until RD to EX2 have drained and the thread's
replay buffer is empty, and STATUS reads Stopping until then, for at least
one cycle even when the thread was Halted. It then sets the PC to START_PC,
clears the loops, IRQ_PENDING, the interrupt enable (STATUS bit 3) and the
fault cause, drops a barrier release that the thread has not used, and
leaves the thread Halted with reason soft reset. FAULT_PC, EPC, CAUSE,
IRQ_ENABLE, the breakpoints, EVENT_CAUSE, SYS_CAUSE, the other architectural
registers, the counters and every other register of the thread block keep
their values.

During a step, issue is opened for one cycle and then held closed for one
or two cycles in turn, until the bundle reaches RD. The changing gap keeps
the open cycles from lining up with the scheduler's priority rotation, which
would otherwise keep a low-ranked thread from issuing. A stepping thread
does not enter an interrupt, which stays pending.

End of a drain
~~~~~~~~~~~~~~

A thread drains for a host halt, a soft reset, an interrupt entry or the
bundle of a step. Its own bundles go on committing while it drains, and they
can end the drain early. When several outcomes meet in one drain, the first
in this table decides the state and the halt reason.

===== ============================================ ============================================
Order Event                                        Outcome
===== ============================================ ============================================
1     a fault of a bundle in EX2                   Halted, reason fault, cause in STATUS
2     a breakpoint at the bundle in EX2            Halted, reason breakpoint
3     a HALT that commits                          Halted, reason halt operation
4     the stepped bundle has drained               Halted, reason step
5     a pending host halt                          Halted, reason host
6     the interrupt of an interrupt drain          Running from the vector
===== ============================================ ============================================

Events 1 to 3 happen at the bundle in EX2 and end the drain at once. A
fault or a breakpoint drops the younger bundles in RD and EX1, and a HALT
has none behind it. A fault and a breakpoint at the same bundle give a
fault. A breakpoint at the bundle of a HALT stops the thread before that
bundle commits, so the HALT does not act. Events 1 to 4 raise the thread's
halt event (SYS_CAUSE bit 0). A fault and a breakpoint set FAULT_PC to the
PC of their bundle.
The drain of a step starts when its bundle is issued, even in the cycle of
a halt or soft reset write, so that bundle always ends the step (row 4).
An interrupt that is not entered stays pending. A control operation that is
withdrawn during a drain puts the thread to sleep for at least one cycle,
which withdraws its barrier arrival, and the sleep then acts on what is
pending: a pending soft reset or halt leaves the sleep as in the table of
commands, an interrupt of an interrupt drain is entered at once, and the
bundle of a step runs again, as the step, when the sleep ends.

A pending soft reset is taken last. When an event of rows 1 to 4 ends the
drain, its halt event, halt reason, fault cause and FAULT_PC are recorded as
above, but STATUS reads Stopping, and the thread goes on to the reset. A
pending host halt and an interrupt do not act, because the reset clears
IRQ_PENDING. The reset then sets the halt reason to soft reset and clears
the fault cause, while SYS_CAUSE bit 0 and FAULT_PC keep what the event
wrote.

No command is lost, and none waits long. Call W the cycle in which
``PREADY`` is asserted for the RUN_CTRL write, and E the first cycle from
W + 4 on in which the thread's replay buffer is empty. A halt that is not
ignored leaves STATUS at Halted from cycle W + 5 at the latest, unless a
soft reset is pending, which then decides. A soft reset leaves STATUS at
Halted from the later of cycles W + 6 and E + 2 at the latest. Neither
bound depends on what the thread's control operations, interrupts and
faults do meanwhile. A start, resume or step that acts gives Running in
cycle W + 1.

The drain of a host halt starts in cycle W + 1, and a soft reset written in
any cycle of it, the first included, is kept and taken last as above. Note
that two writes at the unit's APB port are at least three cycles apart,
because every access takes a setup cycle and two access cycles. A soft reset
written through APB after a host halt therefore lands in the third cycle of
the halt's drain at the earliest, and only the decoded register write inside
the unit can place it in the first two.

Interrupts
----------

A rising edge on ``irq_i[n]`` sets IRQ_PENDING bit n in every thread whose
IRQ_ENABLE bit n is set. A running thread with interrupts enabled (STATUS bit
3) and an enabled pending line stops issue and drains. If it then still has
interrupts enabled and a line pending, the lowest such line n is taken:
EPC = PC, CAUSE = n, interrupts are disabled, the pending bit is cleared and
the thread is redirected to ``VECTOR_BASE + 32 * n``. A sleeping thread takes
an interrupt at once with the withdrawn bundle's PC as EPC, unless it sleeps
on the bundle of a step, which leaves the interrupt pending. RTI returns to
EPC and enables interrupts.

Semaphores and barrier
----------------------

SEMTAKE takes a free semaphore at commit or is withdrawn, and the thread
sleeps until the semaphore is free and then runs the bundle again. SEMGIVE
and BARRIER are withdrawn while the thread's replay buffer holds entries, so
older memory accesses take effect first. A BARRIER with thread mask m (its own
thread always included) completes when every thread in m has arrived. The
thread that completes it releases the others in m, which then run their
BARRIER again and complete. An arrival counts only while its thread sleeps
at the BARRIER. When the thread leaves the sleep for any reason (interrupt,
halt, soft reset or a wake that runs the bundle again), its arrival is
withdrawn. A soft reset also drops a release that the thread has not used
yet. A host SEMn read and a thread's SEMTAKE in the
same cycle see each other, so only one of them takes the flag.

Events
------

``event_o[t]`` is high while any bit of EVENT_CAUSE and EVENT_ENABLE, or of
SYS_CAUSE and SYS_ENABLE, is set in both. The host clears a cause by writing
one to it. A cause that is set in the cycle in which a write clears it stays
set, so an event is never lost to a clear of an older one.

Verification
------------

``dv/unit/ctrl/tb_gj_ctrl.sv`` (tests ``ctrl_unit`` and ``ctrl_unit_seed2``
in ``dv/tests/ctrl.list``) drives the unit alone with an APB manager task. It
checks the reset values, PSLVERR cases, the DMA window, register read-back and
the outputs they drive, host semaphores, start, commit and the commit trace, a
decode fault and a memory fault with their status and event, resume and host
halt, a taken branch, MTCR broadcast and MFCR, an interrupt taken at the
right vector with EPC and CAUSE, MFCR of another thread's EPC, STATUS
and THREADID, and the debug register access: reads and writes of every
class against a register model behind the ports (vector words and
accumulator half lanes included), control register writes on the broadcast
and their effect on STATUS, IRQ_ENABLE, MFCR and the loop copy carried by the
resume redirect, a control register write held behind an MTCR in EX2, the PC
write and its redirect, ``PSLVERR`` for a running thread, both start bits,
class 7, every undefined control register number and every index or word past
a class's end, an access held while the replay buffer is not empty, and a
held access dropped when its thread resumes. It also checks the register
header's debug map (offsets, fields, class values, register counts and
control register numbers) against the package. The unit test runs the large
build only, where every WORD value of an accumulator is defined, so the
refusal of an accumulator word past the end is not exercised. The vector
unit testbench (``dv/tests/vector.list``) reads every vector word and
accumulator half lane of every thread through the real debug ports, compares
them with its model, writes one word and one lane per thread and checks that
a store and a VRD of the pipeline then see the written values. ``dv/unit/ctrl/tb_gj_ctrl_regs.sv`` (tests ``ctrl_regs`` and
``ctrl_regs_small`` in ``dv/tests/ctrl.list``) runs in both builds, taking the
line size from the register header. It checks the reset values of every
region and of the unit's counters, 400 random REGIONr_BASE and REGIONr_LIMIT
writes against the rules above on the bus and on ``regions_o``, and 24
PERF_CTRL clears while DMA beats and credit stalls arrive at random, comparing
CYCLE_LO, DMA_BEATS and ISSUE_STALL with sums of the events that the
testbench records cycle by cycle. It also sets a DMA event in the cycle of a
SYS_CAUSE write that clears it. The system cases in ``dv/tests/system.list`` cover
single-step (``sys_run_control``), interrupts in several threads
(``sys_irq_multi``) and a soft reset at a barrier (``sys_barrier_sleep``).
The unit test also checks four run-control rules: a halt and a soft reset
against a withdrawn SEMTAKE that reaches EX2 in each of the cycles W to
W + 3, with the sleep seen and the bound of each command, a soft reset of a
halted thread that reads Stopping while its replay buffer is not empty and
Halted two cycles after it empties, writes with several command bits, and a
soft reset in each of the four cycles of a host halt's drain past a bundle
in RD, EX1 and EX2, with the replay buffer empty and busy. For the last one
the testbench drives the decoded register write for one cycle in place of
the APB block, so the reset can land one or two cycles after the halt, and
it checks that the thread reads Stopping until it halts within the bound
with reason soft reset, at START_PC and without a halt event.
The unit test does not check breakpoints, sleeping on SEMGIVE, BARRIER and
WAIT, RTI, loop stepping at commit, the per-thread counters other than the
reset values of PERF_BUNDLES and PERF_CREDIT, or the LSU counters, which the
unit only maps. The top-level cases cover them.

The run-control cases in ``dv/tests/verif_runctl.list``
(``dv/tb/gj_runctl_tests_pkg.sv``) run in both builds. Each one sweeps the
cycle of its RUN_CTRL write, one cycle at a time, across the drain it
targets, checks STATUS, the PC, SYS_CAUSE, FAULT_PC, IRQ_PENDING and the
bounds of the section "End of a drain" against a cycle-by-cycle record of
the thread's state, and fails when a drain position it names was not hit.

.. table:: Run-control cases

   ======================= ==========================================================================
   Case                    What it checks
   ======================= ==========================================================================
   ``runctl_withdraw``     halt and soft reset against a withdrawn SEMTAKE, SEMGIVE, BARRIER and WAIT,
                           the withdraw at W to W + 3 and the thread asleep at W, then the rest of the
                           run against the reference model
   ``runctl_stop_reset``   soft reset in each cycle of an interrupt drain, a step and a host halt
                           (from the third cycle of the halt's drain), and SYS_CAUSE bit 0 when the
                           step's bundle committed
   ``runctl_reset_halted`` soft reset of a thread halted by HALT, a host halt, a fault, a breakpoint
                           and a step, with an interrupt pending and interrupts enabled, then a new run
                           against the model
   ``runctl_drain_events`` a fault, a HALT and a breakpoint reaching EX2 one to four cycles after a
                           halt or soft reset write, and writes that end the drain before the event
   ``runctl_halt_irq``     a host halt in each cycle of an interrupt drain, which leaves the line
                           pending and the interrupt not entered
   ``runctl_command_bits`` all 32 values of RUN_CTRL bits 4:0 in a halted, a running and a sleeping
                           thread, no PSLVERR, and no ignored command acting later
   ``runctl_step_events``  a step onto a bundle that holds a MAC beside an illegal operation, a load
                           or a store outside its data regions, a misaligned load, a PC outside the
                           execute region, or HALT with a vector load, after two steps whose MACs
                           and vector loads meet the other threads' loads on one bank, with
                           STATUS, FAULT_PC, SYS_CAUSE, the PC, the accumulators, the commit trace
                           and the data checked against the model, and the other threads' runs
   ======================= ==========================================================================

In ``runctl_step_events`` the last step is written zero to four cycles after
the step before it has halted, and each target needs at least one write
that lands while the older loads still wait in the replay buffer. In the
large build, where three threads load from the bank, the case also needs
those loads to be waiting when the target's halt event is raised. In the
small build, with one other thread, they have landed by then. The MACs of
the older steps have written their accumulators before the write, because
it lands no earlier than three cycles after the halt, so only the target's
own MAC is in flight at its fault or HALT.

The top-level case ``dbg_regs`` (two seeds in ``dv/tests/debug.list``)
halts a thread inside its loop, reads every register that the program has
written and compares it with the reference model stepped to the same
number of bundles. It reads every register of a thread that filled them all
before its HALT, checks ``PSLVERR`` on a running thread, writes scalar,
predicate, address and modifier registers of the halted thread, resumes it,
and compares the commit trace, the stored data and the final registers with
the model given the same writes. These cases do not yet reach the vector,
accumulator and control classes or the PC write. The case ``dbg_step`` stops a thread at a
breakpoint, writes two scalar registers, takes five single steps and after
each one compares the PC and the registers with the model, then runs to the
end and compares the trace and the stored data. Registers are not reset, so
a register that neither the program nor the host wrote is not compared.

Limitations
-----------

MFCR of a DMA control register (0x40 to 0x7f) reads 0, because the DMA's
registers reach the unit only through the APB window, and no test covers
that gap. The case where a debug access waits for the replay buffer, and its
drop on resume, are checked only in the unit test. The one top-level case
that halts a thread with loads still waiting (``runctl_step_events``) waits
for them to land before it reads registers.

A soft reset that waits for replay entries of a halted thread, and a soft
reset in the first two cycles of a host halt's drain, are checked only in
the unit test.
