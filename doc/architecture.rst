Microarchitecture
=================

Gwangju-DSP has one clock. Each cycle the thread scheduler merges whole
bundles from up to four threads onto eight issue slots. Operations run in
fixed-latency pipelines that read per-thread register files. Loads and stores
go to an eight-bank data memory, and a bank conflict sends only the losing
access to a replay buffer, so issue waits for memory only when a thread runs
out of replay credits. This chapter gives the timing and the contracts
between the units at the depth a designer of one unit needs. The instruction
set is in the ISA chapter and the ports and registers in the interface
chapter.

Units
-----

.. table:: Units and their instances in ``gj_dsp``

   ============== ============ ==============================================================
   Instance       Module       Contents
   ============== ============ ==============================================================
   ``u_fetch``    gj_fetch     program memory, fetch arbiter, fetch queues, align, loop buffer
   ``u_dec``      gj_dec       decode, bundle legality, IS holding register, scoreboard
   ``u_sched``    gj_sched     slot merging, twin steering, issue share, wait bound, credits
   ``u_scalar``   gj_scalar    scalar and predicate files, S0, S1, C, guards, scalar operands
   ``u_agu``      gj_agu       address registers, M0 and M1 address stage, protection check
   ``u_vrf``      gj_vrf       vector registers, vector operands with bypass
   ``u_vmac``     gj_vmac      V0, V1, accumulators
   ``u_valu``     gj_valu      V2, shuffle, reductions, Gold generator
   ``u_lsu``      gj_lsu       bank arbiter, banks, replay buffers, forwarding, return lanes
   ``u_dma``      gj_dma       DMA channels and AXI4 manager
   ``u_host``     gj_host      AXI4 subordinate into both memories
   ``u_ctrl``     gj_ctrl      APB registers, commit, run control, interrupts, semaphores
   ============== ============ ==============================================================

Pipeline
--------

A bundle issued in cycle p passes these stages. Every thread issues at most
one bundle a cycle, so a thread holds at most one bundle in each stage.

.. table:: Stages of a bundle issued in cycle p

   ====== ===== ==================================================================
   Stage  Cycle Work
   ====== ===== ==================================================================
   F1, F2       program memory read of one packet for one thread
   AL           align extracts the next bundle, or the loop buffer supplies it
   DE           decode, legality, source and destination lists
   IS     p     scoreboard readiness, merge, steering
   RD     p+1   operand read from the register files
   EX1    p+2   bypass, guard, ALU, address generation, protection check, branch
                resolution, MAC products in carry-save form
   EX2    p+3   commit point, bank arbitration, multiply, MAC pairing in carry-save
                form
   EX3    p+4   bank access, forwarded store data read, MAC accumulate
   EX4    p+5   bank read data, load merge and alignment, readout saturation
   ====== ===== ==================================================================

Result timing
~~~~~~~~~~~~~

A result of latency L sits in a flip-flop, its write port, during cycle
``p + 2 + L`` and is written into its register file at the end of that
cycle. For L = 1 this is the EX2 cycle, so the value is written at the commit
point. Every register file serves its readers from two places:

* RD reads the file, with write-through from every write port that is valid
  in the same cycle,
* EX1 replaces an operand by the data of any write port that writes the same
  thread and register in the same cycle (the EX1 bypass).

Both bypasses come from flip-flops. A consumer issued in cycle q therefore
sees a result of latency L when ``q >= p + L``, which is exactly the declared
latency counted in cycles. A thread never issues more than one bundle a cycle,
so the cycle distance is never shorter than the bundle distance.

Write ports are already gated by the commit decision. A write port in its EX2
cycle is valid only when its thread's ``kill`` is low.

Operand ownership
~~~~~~~~~~~~~~~~~

The scheduler sends every issued operation to the RD stage as a ``gj_op_t`` on
its physical slot (``rd_op``). Decode fills the register fields that the
operation reads, so the register files need no knowledge of operation codes:

.. table:: Source fields of ``gj_op_t``

   ============= ================================================================
   Field         Read by
   ============= ================================================================
   gpred, gneg   ``u_scalar`` for every slot, delivered as ``ex1_guard[slot]``
   sa, sa_en     ``u_scalar``, delivered as ``ex1_sa[slot]`` (scalar source A)
   sb, sb_en     ``u_scalar``, delivered as ``ex1_sb[slot]`` (scalar source B)
   va, va_en     ``u_vrf``, delivered as ``ex1_va[slot]`` (vector source A)
   vb, vb_en     ``u_vrf``, delivered as ``ex1_vb[slot]`` (vector source B)
   ============= ================================================================

All five are valid in the EX1 cycle of the operation with both bypasses
applied. Decode maps the ISA's fields to them as follows: scalar stores put
their data register in ``sb``, vector stores put theirs in ``va``, MOVSH reads
``d`` as ``sa``, LOOP and JR read their register as ``sa``, and the
vector-by-scalar MAC operations read ``b`` as ``sb``. ``imm`` carries the
format's immediate, already sign- or zero-extended as the ISA says.

Address registers and modifiers belong to ``u_agu``, accumulators to
``u_vmac`` and the Gold state to ``u_valu``. Each keeps its own bypass. The
accumulator of a MAC is read in EX2 and takes the EX3 writes of both MAC
slots through a bypass, so back-to-back MACs into one accumulator never wait.

Register write ports
~~~~~~~~~~~~~~~~~~~~

.. table:: Write ports

   ============ =============================================== ==================
   File         Ports                                           Owner of the file
   ============ =============================================== ==================
   scalar       S0 ALU, S0 multiply, S1 ALU, S1 multiply, C,    ``u_scalar``
                V2 (``v2_swb``, latency 2), four load lanes
   predicate    S0, S1, C                                       ``u_scalar``
   vector       V0, V1 (``mac_wb``), V2 latency 1 and latency   ``u_vrf``
                2 (``alu_wb[0]``, ``alu_wb[1]``), four lanes
   address      M0, M1                                          ``u_agu``
   accumulator  V0, V1                                          ``u_vmac``
   ============ =============================================== ==================

Two writes to one register never meet in one cycle, because the scoreboard
orders the landing cycles of writes to a register strictly (see below).

Commit and faults
~~~~~~~~~~~~~~~~~

EX2 is the commit point. ``u_ctrl`` keeps, per thread, a record
(``gj_binfo_t``) of the bundle in RD, EX1 and EX2, taken from ``rd_info``. In
each cycle it combines, for the bundle of thread t in EX2, the fault that
decode attached to the bundle and the memory faults ``mfault`` of the AGU, and
drives ``kill[t]`` in the same cycle. A killed bundle writes nothing: every
unit drops the thread's operations in RD, EX1 and EX2 and suppresses their
writes, stores and control outcomes. Operations in EX3 and EX4 belong to
older bundles and complete. ``u_ctrl`` then halts the thread with the cause
and the bundle's PC.

A bundle that decode found illegal, or that the front end fetched with a
fault, is issued with no operations, so it occupies no slot and reaches EX2
only as a record.

Control operations
~~~~~~~~~~~~~~~~~~

A bundle with a control operation (``binfo.ctl``) blocks its thread's issue
from the cycle after it issues until it has passed EX2. The C slot resolves
the operation in EX1 and presents the outcome in EX2 as ``ctl``
(``gj_ctl_t``). ``u_ctrl`` acts on it at commit:

* not taken, or a control operation that completes in place (EVENT, SEMGIVE,
  MTCR to a register that does not affect the front end): ``ctl_release[t]``
  is asserted for one cycle and the thread continues with the bundles already
  queued,
* taken branch, JR, RTI, LOOP or LOOPI, MTCR to a loop register: the
  architectural PC and the committed loop copy are updated, and
  ``redirect[t]`` restarts the front end one cycle later with the PC and the
  committed loop copy,
* SEMTAKE or BARRIER that cannot complete, WAIT: the bundle is withdrawn
  without a fault (``kill[t]`` asserted, no halt) and the thread sleeps with
  its PC at that bundle until the condition changes, then re-executes it.
  An interrupt, halt or soft reset takes a sleeping thread at once and saves
  the bundle's own PC, so a waiting barrier arrival is withdrawn,
* HALT: the thread halts after the bundle commits.

``redirect[t]`` also flushes the thread's fetch queue, its DE and IS
registers and clears its control block in the scheduler.

The architectural PC of a thread is the PC of the next bundle to commit. At
each commit it becomes the branch target, the loop start (when the bundle
is the last of an active loop body, no branch is taken and the count stays
above zero) or the next sequential PC. Interrupts, halts, faults, single-step
and resume use it. The front end keeps its own loop copy, which runs ahead of
commit. Every redirect reloads it from the committed copy, including taken
branches and returns from interrupts, so a branch inside a loop body never
loses an iteration.

A taken branch costs its thread 8 cycles, so the target issues 9 cycles
after the branch when its bundle sits in one packet. A control operation that
is not taken costs 3 cycles, and the next bundle issues 4 cycles after it.
Other threads use the free slots.

Scoreboard
----------

``u_dec`` holds, per thread and per register (scalar, predicate, address,
modifier, vector, accumulator and the Gold state), the landing cycle of the
latest pending write as a count of cycles from now, and two flags: load
unresolved and waiting on a replay. Readiness is evaluated on the bundle in
IS from state registered at the end of the previous cycle, which holds the
thread's own last issue and the LSU's loss reports.

* A source is ready when its pending write lands no later than the cycle in
  which the bundle reads it (EX1, or EX3 for the accumulator of a MAC) and
  it is not waiting on a replay.
* A destination is ready when the pending write to it lands strictly before
  the bundle's own write, and no load to it is unresolved or waiting on a
  replay.
* A load sets its destination unresolved at issue. A loss in its EX2
  cycle turns it into waiting on a replay. Otherwise it resolves and counts
  down normally. A replay granted in cycle g sets the landing to cycle g+3.
  The LSU sends both reports (``mloss``, ``mland``) from registers a cycle
  after the event, and the scoreboard applies each as of the cycle it
  describes.

The unresolved flag closes the case where a younger write to a load's
destination issues before the load's bank outcome is known and the load
then lands after it. Latency-honoring code never meets it, because such a
write can issue only four bundles after the load, when its outcome is known.

A write-after-read never needs a wait. Operands are read in RD and EX1, every
write lands in EX2 or later, and a replayed store keeps its data in its
replay entry.

Thread scheduler
----------------

Each cycle ``u_sched`` takes the IS bundle of every thread that is running,
ready, not blocked by a control operation and holds enough credits, and places
them in priority order. A bundle is placed when all its slots are free. A
bundle that names one slot of a twin pair (V0 and V1, M0 and M1, S0 and S1)
may be steered to the other slot of the pair when its own is taken. The
operation keeps ``enc_slot``, and an M operation keeps its encoded slot for
memory order. Bundles are never split.

Priority rotates by one thread every cycle. Each thread also has a minimum
issue share (``share[t]``, bundles per 256-cycle window) and a wait bound
(``wait_bound[t]``, cycles). Threads that have had an issuable bundle for
``wait_bound[t]`` cycles without issuing go first, together with threads
behind a floor of min(``share[t]``, 256 / T) bundles paced over the window,
where T is the number of threads.
Threads behind their share paced evenly over the window follow, then threads
below their share, then the rest, each group in the rotating order because a
fixed order would let two low threads take turns while a third waits. A
bundle that is issuable from cycle c issues by cycle c + ``wait_bound`` + T,
and a thread issuable throughout a window issues at least its floor there,
whatever the other threads' settings. The shares are met in every window
when the shares and wait bounds keep to the condition of the issue chapter's
guarantee table.

Replay credits: a thread holds 18 credits, one for each entry of its replay
buffer. The 18 entries are the 8 replay entries of the requirements plus 10
for the thread's accesses between IS and the cycle in which their credit
reaches the scheduler. The LSU returns every credit from a register, one
cycle after the access left EX2 without an entry or after its entry was
freed, because the same-cycle return of accesses that complete in EX2 did
not meet the clock. An access therefore holds its credit for four cycles
(IS, RD, EX1 and EX2) plus the return cycle, and a thread that issues two
memory operations in every bundle holds 10 credits that way. With fewer, it
would stop at its first loss, although it depends on nothing that the loss
delays. A bundle takes one credit per memory operation at issue and issues
only if it holds enough. When ``kill[t]`` is asserted, the scheduler returns
the credits of the thread's bundles in RD and EX1 itself, because they never
reach the LSU.

Front end
---------

``u_fetch`` presents at most one aligned bundle per thread (``bundle_o[t]``)
and moves on when ``bundle_ready[t]`` is high. The program memory port serves
the host first and otherwise one thread whose queue has room and that is not
running from its loop buffer, rotating among threads. ``run[t]`` low stops the
thread's fetch. A bundle that runs past the end of program memory, or that
has a byte outside every execute region of the thread, is passed on with its
fault and no operations.

Memory system
-------------

Each thread has eight protection regions. A region covers whole lines, from
the line that holds its base to the line that holds its limit, and grants any
of read, write and execute. A line is 64 bytes in the large build and 32 in
the small build. The low bits of a region's base read as zero and those of
its limit read as one, whatever was written. Execute is checked against
every byte of a bundle and read and write against data addresses. A data
access is allowed only when every byte of it, taken modulo the memory size,
lies in an enabled region of the thread that grants the permission. An access
touches at most two lines and each line lies wholly inside or outside every
region, so the AGU compares only the first and the last byte with the bounds,
and a hole of one line between two regions is still seen. Region 0 resets to
the whole space with all three permissions.

The data memory sits at address 0 of every thread's data space and wraps
modulo its size. Line n lives in bank n mod 8. Each bank is a one-port RAM
with a byte write mask that serves one line access a cycle. The AGU sends the
two memory requests of EX2 as ``mreq[slot]`` with the store data in
``mreq_data``. An access whose guard was false arrives with ``exec`` low and
only returns its credit. The AGU checks each access against the regions in
EX1 and reports its fault as ``mfault[slot]`` in EX2, from a register.

The bank arbiter runs in EX2. Replays go first, then new accesses (M0 before
M1), then the DMA's inbound and outbound streams and the host. A DMA stream
that has lost a bank three cycles running wins it on the fourth, and the host
wins after 15. A new access that loses any line goes to its thread's replay
buffer. Loads return through four lanes claimed at the grant of their last
line. A lane's write port is valid three cycles after that grant. Same-bundle
order, forwarding and the replay rules are given in the LSU section of the
interface chapter.

No cycle searches the replay entries. Each bank keeps a queue of the entries
that still need a line in it, in the order in which they were appended, and
the head of the queue, held in a register, is the bank's replay candidate. A
new access that loses a line is appended at the end of EX2 (M0 before M1)
into a stage of two places, which enters the queue's ring in the next cycle,
so the outcome of EX2 reaches no ring pointer. It is the head in the next
cycle when the queue was empty. A head that must wait for an older entry of
its thread leaves the head and is appended again at the tail, so it never
holds other threads' replays behind it. Each
queue holds every entry of the block (72 in the large build, 36 in the small
one). Entries that wait only for a lane have a queue of their own. Lane
claims rank the heads by an allocation stamp, so the oldest entry always
ranks first. The kill gates the appends as it gates the allocation.

Load-store pipeline
~~~~~~~~~~~~~~~~~~~

The load-store unit spreads the work of one access over four cycles so that
each stage fits the 2.5 ns clock. The replay candidate of every bank is the
registered head of its queue, and the bank inputs are registered at the end
of EX2, so the RAM macros see only flip-flops. The tables give the stages of a new access in
EX2 in cycle g and of a replay entry granted in cycle g.

.. table:: Stages of a new access in EX2 in cycle g

   ====== ===== ====================================================================
   Stage  Cycle Work
   ====== ===== ====================================================================
   EX2    g     line, bank and byte masks, order search over the
                thread's own 18 entries, bank grants, lane claim, loss report,
                fields written into the entry chosen for it, valid bit and queue
                appends, credit return registered, bank inputs registered (kill
                gates the write enable only), forwarding choice registered
   EX3    g+1   bank takes the access, forwarded store data read from its entry or
                from the older store of the bundle
   EX4    g+2   bank read data merged over the forwarded or held bytes, rotated
                and extended into the lane register, part-line data written into
                the entry
   WB     g+3   lane write port valid
   ====== ===== ====================================================================

.. table:: Stages of a replay entry granted in cycle g

   ====== ===== ====================================================================
   Stage  Cycle Work
   ====== ===== ====================================================================
   head   g-1   the entry becomes the head of its bank's queue, or of the lane
                queue for an entry that waits only for a lane
   EX2    g     the head is granted unless it waits for an older entry of its
                thread or a starving DMA stream or the host takes the bank, lane
                ranks among the nine heads by stamp, bank inputs registered, entry
                updated, head refilled (a store entry is freed at the end of g)
   EX3    g+1   bank takes the access, the load entry drains and is freed at the end
   EX4    g+2   bank read data merged over the entry's bytes into the lane register
   WB     g+3   lane write port valid
   ====== ===== ====================================================================

A new entry made in g can be the head in g+1, so a lost access still replays
one cycle after its EX2 at the earliest. A killed access is never appended.
DMA and host reads return their data from the macros in g+2.

Reset
-----

``rst_ni`` is asserted asynchronously and released through the reset
synchronizer, and it resets every control register. Datapath registers,
register files, accumulators and memories are not reset and hold unknown
values until written. No port accepts a transfer while the logic behind it is
in reset.

Commit-trace points
-------------------

The testbench observes the architectural writes at these signals. Each is an
array with one element per write port, valid in the cycle the write happens
(after the commit decision), and carries the thread.

.. table:: Commit-trace signals inside ``gj_dsp``

   ============================ ======================================= ============================================
   Signal                       Type                                    Meaning
   ============================ ======================================= ============================================
   ``u_scalar.trace_swb``       ``gj_swb_t [N-1:0]``                    scalar register writes
   ``u_scalar.trace_pwb``       ``gj_pwb_t [N-1:0]``                    predicate writes (P0 writes are dropped)
   ``u_vrf.trace_vwb``          ``gj_vwb_t [N-1:0]``                    vector register writes
   ``u_vrf.trace_vdata``        ``logic [N-1:0][VecBits-1:0]``          their data
   ``u_agu.trace_awb``          ``gj_swb_t [N-1:0]``                    address (idx 0-7) and modifier (idx 8-15) writes
   ``u_lsu.trace_memw``         ``gj_memw_t [7:0]``                     bank writes, one per bank
   ``u_lsu.trace_mask``         ``logic [7:0][VecBytes-1:0]``           their byte masks
   ``u_lsu.trace_wdata``        ``logic [7:0][VecBits-1:0]``            their data
   ``u_ctrl.trace_commit``      ``logic [Threads-1:0]``                 a bundle of the thread committed this cycle
   ``u_ctrl.trace_pc``          ``logic [Threads-1:0][15:0]``           its PC
   ============================ ======================================= ============================================
