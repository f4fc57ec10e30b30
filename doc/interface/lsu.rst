Load-store unit
===============

``gj_lsu`` holds the eight data banks, the bank arbiter, the replay buffers,
store-to-load forwarding and the four load return lanes. It sees the two
memory requests of EX2 (``mreq_i[0]`` on physical slot M0, ``mreq_i[1]`` on
M1), resolves each one in its EX2 cycle and either completes it there or
keeps it in a replay entry of its thread until every line is done.

Ports
-----

.. table:: Ports of ``gj_lsu``

   ===================== ====== ==================================================================
   Port                  Dir    Meaning
   ===================== ====== ==================================================================
   ``mreq_i[1:0]``       in     memory requests in EX2 by physical slot
   ``mreq_data_i[1:0]``  in     store data (vector: whole width, scalar: bits 31:0)
   ``kill_i[t]``         in     thread t's bundle in EX2 faulted, same cycle
   ``mloss_o[1:0]``      out    new load that did not complete in the last cycle's EX2 (registered)
   ``mland_o[3:0]``      out    replayed load that claimed lane n in the last cycle (registered)
   ``lane_o[3:0]``       out    lane write ports, valid three cycles after the grant
   ``lane_next_o[3:0]``  out    tags that ``lane_o`` will carry in the next cycle
   ``lane_data_o[3:0]``  out    lane data (scalar loads extended in bits 31:0)
   ``credit_ret_o[t]``   out    credits returned to thread t in this cycle (registered), see Credits
   ``replay_empty_o[t]`` out    thread t holds no entry (registered)
   ``dma_wr_*``          in/out DMA inbound lines, one per bank, one granted per cycle and written then
   ``dma_rd_*``          in/out DMA outbound line reads, one per bank, one granted per cycle, data two cycles later
   ``host_*``            in/out host line access, read data two cycles after the grant, from the macros
   ``perf_clear_i``      in     clears ``perf_o``
   ``perf_o``            out    replay counters
   ===================== ====== ==================================================================

Scalar ``size`` is 0 for a byte, 1 for a half and 2 for a word. The value 3
is taken as a word.

Source files
------------

``rtl/lsu/lsu.f`` lists the unit's files. ``gj_lsu`` decodes the new
accesses, drives the bank ports and the loss and landing reports, and
connects the modules below by name. The modules pass the entries to each
other as one array of entry records (``record_t``), and the span, queue place
and lane record types are passed to them as type parameters. Every module
takes a line's bank from ``bank_of_line`` in the shared package. A thread's
group of entries is indexed with only the thread bits that the build has
(one in the small build), so that no read can pass the end of the entry
arrays.

.. table:: Files of the load-store unit

   ====================== ===============================================================
   File                   Contents
   ====================== ===============================================================
   ``gj_lsu.sv``          top: decode, bank port select, loss and landing reports
   ``gj_lsu_entries.sv``  replay and holding entries, allocation, part-line merges,
                          forwarding data, allocation stamps and credit returns
   ``gj_lsu_order.sv``    order and forwarding search against the thread's entries and
                          within the bundle, with its offset checks
   ``gj_lsu_queues.sv``   the bank queues and the lane queue, with their appends
   ``gj_lsu_queue.sv``    one queue: a ring of entry numbers, a stage for new accesses
                          and a registered head
   ``gj_lsu_grant.sv``    replay and new-access bank grants, lane claims and the lane
                          records for the return path
   ``gj_lsu_agents.sv``   DMA and host arbitration and read returns
   ``gj_lsu_banks.sv``    bank input registers and the RAM wrappers
   ``gj_lsu_return.sv``   EX3 and EX4 of the return lanes
   ``gj_lsu_perf.sv``     bank conflict flags and replay counters
   ====================== ===============================================================

The unit does not check protection. The AGU checks every request in EX1 and
reports its fault to the control unit in EX2 (see the AGU section of the
scalar chapter). A faulting access reaches the unit like any other, and
``kill_i`` drops it.

Pipeline
--------

The unit is pipelined so that every stage starts and ends at flip-flops.
The bank inputs of a grant in cycle g are registered at the end of g, the
banks take them in g+1 and their read data is used in g+2. Load latency stays
4, because the lane write port is still loaded at the end of g+2.

.. table:: Timing of one line access granted in cycle g

   ===== ===============================================================
   Cycle Work
   ===== ===============================================================
   g-1   the entry becomes the head of the bank's queue
   g     EX2: arbitration, lane claim, entry update, bank inputs registered
   g+1   EX3: bank access, forwarded store data read from its source
   g+2   EX4: bank read data, merge with the entry's or the store's bytes,
         rotate into register order, extend scalars
   g+3   lane write port valid, register file written at the end
   ===== ===============================================================

Data for a line that a load receives before its last line is written into
its entry at the end of g+2. The entry's other line is granted at g+1 at the
earliest, so its merge in g+3 always sees the first line. A load entry is
read for its merge in g+2 and freed at the end of g+1, and a new access can
take the entry in g+2 at the earliest, so its writes land after that read.

Note that ``kill_i`` reaches only the write enable of the registered bank
inputs, the entry's valid bit, the queue appends, the credit register and the
lane and loss reports. A killed new access still reads its banks in g+1.

The loss and landing reports (``mloss_o``, ``mland_o``) are registered, so
they reach the scoreboard in g+1 for a loss in EX2 or a lane claimed in g.
The scoreboard applies a report in the cycle it arrives as if it had come a
cycle earlier, and a consumer of a replayed load still issues in g+1.

Bank arbitration
----------------

Each bank is granted to one requester per cycle in this order:

#. a DMA stream or the host that has reached its starvation bound (DMA write
   stream, then DMA read stream, then host),
#. the head of the bank's replay queue,
#. new accesses, physical M0 first,
#. the DMA write stream, the DMA read stream and the host.

Each DMA stream holds up to 8 lines, one in the place of each bank, and asks
for every bank it holds a line for. It is granted at most one bank per cycle,
its oldest line's bank when that is free, otherwise the next free bank above
it, and the read stream takes only a bank that the write stream did not take.
A DMA stream that holds a line and wins no bank for three cycles running is
given its oldest line's bank on the fourth, and so is a stream whose oldest
line has lost five cycles running. The host wins after losing 15 cycles
running. When both DMA streams reach their bound on one bank in the same
cycle, the read stream waits one more cycle. The DMA chapter gives the
streams and their guarantee. Each line of an unaligned access is arbitrated
on its own.

Each bank keeps a replay queue of the entries that still need a line in it.
The queue is a ring of entry numbers, each with a flag for the entry's
second line, and its head is held in a register, so the bank's replay
candidate for a cycle is known at the start of the cycle. No cycle searches
the entries, and ``mreq_i`` reaches the queues only through the append
enables and the entries' valid bits.

.. table:: Appends to one bank queue's ring in a cycle, in order

   ===== ==================================================================
   Port  Append
   ===== ==================================================================
   0     the older new access of the previous cycle, from the stage
   1     the younger new access of the previous cycle, from the stage
   2     the head, when it waits for an older entry of its thread
   ===== ==================================================================

A new access that loses a line in the bank and takes an entry is written
into a stage of two places at the end of its EX2, and the stage is appended
to the ring in the next cycle. The grants, the lane claims and the kill of
EX2 therefore reach only the stage and the head register, never the ring
pointers. The older new access is the encoded M0 when both belong to one
thread and physical M0 otherwise.

A head leaves when its line is used or when it waits for an older entry of
its thread. The head is then refilled from the ring, or from the first ring
append of the cycle when the ring is empty. When the ring, its appends and
the stage are all empty, the head is loaded with the first new access of
the cycle instead, so a new access that loses in an empty queue is the head
in the next cycle. Seen as one list of head, ring and stage, a queue takes
the head that waits first and then the new accesses of the cycle.

Whether a head waits is formed in the cycle from registers only: its
dependence bits and the older entries' pending lines. A head that waits goes
to the tail, so it never holds other threads' replays behind it. Every
queue can hold every entry of the block (72 in the large build, 36 in the
small one), because each entry is at most once in its head, ring and stage,
and an assertion checks that no queue overflows. The kill gates the appends
as it gates the allocation, so no killed access enters a queue.

A new access requests its banks even when it will be placed behind an older
entry or killed, and a load that gets no lane keeps its banks without using
them. This keeps ``kill_i`` and the ordering checks out of the arbitration
path. The cost is an unused bank cycle, which the other requesters of that
bank see as a loss.

Every starvation bound is taken from the requester's lost counts and, for a
DMA stream, the bank of its oldest line in the previous cycle, for the host
its line in the previous cycle. A DMA stream holds every line until it is
granted and keeps its oldest line the oldest until then, and the host holds
its request, which assertions check, so the forced bank is one that the
requester asks for. The DMA and host requests therefore reach only
their own grants, not the thread grants and the queues.

Return lanes
------------

A load claims a lane in the cycle its last line is granted. Replayed loads
claim lanes oldest first, then new loads with physical M0 first. A load that
gets no lane drops every grant it received in that cycle and tries again. A
new load that is killed in EX2 still counts against the lanes of that cycle,
so a new load on the other slot can miss a lane because of it.

The replayed loads that can claim a lane in a cycle are the heads of the
bank queues and the head of the lane queue, which holds the entries that
wait only for a lane in the order they were made. They rank by allocation
stamp. The stamp is the cycle count of the entry's EX2, with a low bit that
puts the older access of a cycle first, and two stamps compare by the sign
of their difference. Stamps are wide enough that the live ones stay within
half their range while every wait is under the replay bound (16 bits in the
large build, 14 in the small one). The oldest unfinished entry therefore has
lane rank 0.

Replay buffer
-------------

Every thread has ``MemCredits`` (18) entries, and all of them are alike.
They are counted as ``ReplayEntries`` (8), the thread's replay buffer, plus
``HoldEntries`` (10) for its accesses between IS and the cycle in which their
credit reaches the scheduler, and every entry is a credit. A thread that
issues two memory operations in every bundle holds 10 credits in IS, RD, EX1,
EX2 and the return register, so it still has its 8 replay entries for
losses, and one loss does not stop its next bundle.

In every EX2 each request is given a free entry of its thread, chosen from
the registered valid bits (physical M1 takes the second free entry when both
requests belong to one thread), and the request's fields are written into
it whatever the outcome. The lines, the line before the first, the byte
offset and end and both byte masks are kept in the entry in the form the
order search and the bank ports use, so no entry's span is decoded again.
Only the valid bit, the pending lines, the dependence bits, the lane-wait
flag and the queue appends depend on the cycle's outcome. The order of a new
access is checked against its thread's 18 entries only.
The entry records the lines still to do, the store data in line byte order
or the load bytes already read, and the entries of its thread that it must
wait for. A store entry is freed when its last line is granted. A load entry
is freed one cycle later, after its bytes have been read for the merge.

Ordering rules:

* Two accesses order only when their bytes overlap and at least one of them
  is a store. Loads to the same bytes pass each other.
* Within a bundle, the encoded M0 is older than the encoded M1. When they
  overlap and the older one is a store that writes every byte of a younger
  load, the load takes the store's data. Otherwise the younger access is
  placed behind the older one.
* A new load whose bytes are all written by the youngest older store entry
  of its thread that overlaps it takes that store's data. Any other new
  access that overlaps an older active entry of its thread is placed behind
  every such entry. The youngest store is the one that no other overlapping
  store depends on, because every younger store that overlaps the load also
  overlaps a store that holds all of its bytes.
* An entry requests banks only when none of the entries it waits for has a
  line left to do.

A forwarded load still needs a lane. When it gets none, it takes an entry
that waits only for a lane. The forwarding choice is registered in EX2 and
the store data is read from its source in EX3 (g+1), for the lane and for
such an entry. A store entry granted in g is freed at the end of g and can be
taken again in g+1 at the earliest, so its data still holds in g+1.

Credits
-------

``credit_ret_o[t]`` leaves a register. It counts every access of thread t
that left EX2 in the cycle before without taking an entry (completed,
forwarded, ``exec`` low or killed) and every entry of thread t that was
freed in the cycle before. No grant, lane claim or kill reaches the
scheduler's count in its own cycle. The return is registered, and the
thread has 10 holding entries for it, because a same-cycle return of
accesses that complete in EX2 would run from ``mreq_i`` through the bank
arbitration and the lane claims and does not fit the clock.
Because a thread never holds more credits than it has free entries, every
request of EX2 finds a free entry. An assertion checks this.

In every cycle and for every thread, the scheduler's credits, the thread's
memory operations in RD, EX1 and EX2, its valid entries and
``credit_ret_o[t]`` add up to ``MemCredits``. The top-level testbench checks
this sum in every cycle (``gj_credit_mon``).

Replay bound
------------

Every replay finishes within a bound that follows from the queue rules. The
wait W of an entry E is counted from its EX2 cycle to the grant of its last
line, or to its lane claim for an entry that waits only for a lane. Only
entries that are held at the end of that EX2 cycle can be older than E, so
with T threads of C credits at most N = T x C entries, E included, finish
before E does.

Take the oldest unfinished entry O in any cycle. It waits for no other
entry, because an entry waits only for older entries of its own thread, so
O is never appended again and nothing is ever placed ahead of it in a
queue. Ahead of O in each of its queues are at most N - 1 entries. In every
cycle in which O is not granted a line it needs, the head of that bank does
one of the following:

* leaves the queue, granted or appended behind O, at most N - 1 times for
  each queue,
* is O or another entry and loses the bank to a DMA stream or the host at
  its starvation bound, each DMA stream at most once in any four cycles and
  the host at most once in any 16,
* is a load that gets no lane because four older heads claimed the lanes.
  Those four finish in that cycle, and all of them are older than an entry
  that was in the queue before O was last appended, so this happens at most
  L = ceil((N - 1) / 4) times while O is the oldest.

O itself ranks first for a lane. Each of the at most N entries that are the
oldest in turn before E finishes therefore takes at most N + L cycles apart
from the forced agent grants, so
W <= N (N + L) + 2 ceil(W/4) + ceil(W/16). Because ceil(W/4) <= (W + 3)/4
and ceil(W/16) <= (W + 15)/16, this gives
W <= floor((16 N (N + L) + 39) / 7). This is 14,817 cycles in the large build
(N = 72, L = 18) and 3,708 in the small build (N = 36, L = 9).
``ReplayBound`` in ``gj_lsu`` is this formula over the build's entries, and
its assertion in ``gj_lsu_entries`` checks every entry in every test. The
bound is far from tight, because it lets every entry ahead of every oldest
entry and every forced agent grant fall on the entry's own banks. The
top-level case ``lsu_overload`` (three threads and both DMA streams on one
bank) reaches a longest wait of 56 cycles in the large build and 23 in the
small one (tests ``top_lsu_overload`` and ``top_small_lsu_overload``, with
the seeds of their lines).

The LSU proofs, their sizes and their depths are listed in
``dv/formal/README.rst``.

Counters
--------

.. table:: ``perf_o`` fields

   ==================== =====================================================
   Field                Counts
   ==================== =====================================================
   ``replays``          accesses that took an entry
   ``wait_short``       entries whose last grant came 1 to 3 cycles after EX2
   ``wait_mid``         the same, 4 to 12 cycles
   ``wait_long``        the same, over 12 cycles
   ``wait_max``         longest such wait
   ``bank_conflicts``   bank cycles with more than one requester, where
                        every entry in the bank's queue counts as one
   ==================== =====================================================

The counters are updated two cycles after the event.

Protocol models
---------------

Two Murphi models in ``model/`` check the replay protocol: a message model
(``lsu_msg.m``) and a cycle-by-cycle model of the replay queues, the EX2 to
EX4 pipeline and the replay buffers (``lsu_pipe.m``). You run them with
``make model``, which generates each verifier with Rumur, compiles it with
``-O2 -mcx16``, checks both side by side with four threads each and fails
when either model reports an error or the pair runs past the
specification's limit of five minutes. Both models check ownership (a grant,
queue head or merge for a free entry or a line already done is an error),
data (every load against its thread's program-order image, and memory
against that image whenever the thread is idle), order (loads and stores of
one thread that overlap complete in program order) and deadlock.

.. table:: Size of the models

   ==================== ======================== ========================
   Item                 ``lsu_msg``              ``lsu_pipe``
   ==================== ======================== ========================
   Threads              2                        2
   Replay entries       2 per thread             3 for thread 0, 1 for
                                                 thread 1
   Banks and lines      2, one line each         2, one line each
   Queues               not modeled              one per bank and the
                                                 lane queue, 4 places
                                                 each
   Accesses             3 on thread 0 (bundles   3 on thread 0 (bundles
                        of one or two), 1 on     of one or two, pairs in
                        thread 1                 either slot order), 1 on
                                                 thread 1
   Shapes               line 0, the top half of  the same
                        line 1 with the bottom
                        half of line 0 (an
                        unaligned access that
                        wraps), the low half of
                        line 1, thread 1 only
                        the wrapping one
   Kills                none                     thread 1's access
   Other agents         one DMA stream that      one DMA stream that
                        writes line 1, then      writes line 1, with its
                        reads it back            starvation bound (3)
   Return lanes         not modeled              1
   ==================== ======================== ========================

A line has two halves, and every half holds the number of the store that
wrote it, so a value names its writer. Each thread has its own copy of
memory, because order between threads is not defined. Two threads, two
banks and two lines are the smallest size at which requests of two threads
and of the DMA stream collide on a bank, an access waits behind an older
entry of its own thread and a load is split over two lines. The third entry
of thread 0 is the smallest size at which a head that waits for an older
entry is appended again in the cycle in which two new accesses are
appended to its queue, and at which another thread's entry stands behind
such a head.

The message model lets the banks answer requests with grants one at a time
and in any order, so it holds every order in which the queues can grant,
and a grant that its requester does not expect is an error. Every rule
other than the restart after all accesses drain uses up an issue, a bundle,
a line or a DMA step, so a run that cannot finish stops in a state with no
enabled rule, and the checker reports it as a deadlock.

The pipeline model follows the stage tables of the load-store pipeline in
the architecture chapter and the queue rules of this chapter. Each queue is
a list whose first place is the head register. In EX2 a head that must wait
for an older entry of its thread leaves the head, and any other head is
granted unless the starving DMA stream takes the bank. At the end of EX2
the head that waits is appended, then the older new access and the younger
one, which is the order of head, ring and stage in the RTL. A killed access takes no entry and no place in a
queue, and a forwarded load that gets no lane waits in the lane queue,
which competes with the granted heads for the lane by age. In every state
each queue must hold exactly the entries that still need its bank, each
once, and the lane queue exactly the entries that wait for a lane. With
every place of a queue counted once per entry, this also shows that no queue
holds more than every entry, which is its depth. A head that does not name
such an entry, or an append to a full queue, is an error.

A new access is checked against the entries of its thread as they stood at
the start of the cycle and takes an entry that was free then, as the
registered order search and allocation do, so only the same-bundle rule
orders the two accesses of a bundle. A load forwarded from a store entry
reads the store's data in EX3, for the lane or for its lane-only entry,
after the store entry may have been freed at its grant, and a split load's
first line reaches its entry in EX4. The
scheduler's credit count gets every credit back from a register one cycle
after the access left EX2 or the entry was freed, as ``credit_ret_o``
returns them, and a credit returned above the thread's total is an error.
Progress is a bound: entries held for four cycles in which no entry is
freed and no new access completes is an error. A bound of three cycles
fails at this size.

The models leave out the following, each to stay inside the five-minute
limit unless another reason is given:

* Faults in both models, kills in the message model and kills of thread 0
  in the pipeline model, so a killed bundle of two accesses is not checked.
* The host port, the DMA read stream in the pipeline model and three of the
  four return lanes. With one lane, lanes collide at this size.
* Allocation stamps. The pipeline model ranks lane claims by true age. The
  unit's stamps give the same rank only while every live entry is younger
  than half the stamp range, which the replay bound ensures. The simulation
  checks the stamp order (see Proofs).
* The holding entries between IS and EX2. An access reaches EX2 in the cycle
  after it is issued, and a thread has as many credits as entries, so the
  split of 18 credits into 8 replay and 10 holding entries is not checked.
  The model checks that an access that loses always finds a free entry.
* The queue's ring, its stage and the refill of the head register. The
  ``queues`` task of the formal job checks them in the RTL.
* The credit timing in the message model, where an access's credit comes
  back when it completes. This returns credits earlier than the unit does,
  so the model explores every allocation that the unit can make and more.
* The register in front of the banks in the pipeline model. Every bank
  access moves by the same cycle in the unit, so the order of the accesses
  to one bank is the same, and the model applies them at the grant.
* The second entry of thread 1 in the pipeline model, which its one access
  never uses.
* Every shape but the wrapping one on thread 1 (both models), and DMA writes
  to line 0 (pipeline model). The wrapping access needs both banks, so
  thread 1 still meets thread 0 on either bank and the DMA stream on line 1.
* A wait bound per entry. The pipeline model bounds the cycles without
  progress of all entries together.

.. table:: ``make model`` run

   ============== ========== ============ ============ ============ =============
   Model          States     Rules fired  Compile      Check        Done after
   ============== ========== ============ ============ ============ =============
   ``lsu_msg``    601,997    2,320,956    119 s        166 s        285 s
   ``lsu_pipe``   219,201    566,251      294 s        132 s        failed
   ============== ========== ============ ============ ============ =============

The last ``make model`` ran while other jobs kept the load average of the
machine's eight cores at 46 to 61, and it failed. The message model passed
after 285 s, but the pipeline model's compile alone took 294 s, so its check
was stopped at the limit. The pipeline verifier of that run, started again on
its own under a load average near 50, found no error in 132 s. Its check
takes 61 s of CPU time and its compile 31 s, and the message
model's 43 s and 10 s, so on an idle machine the pair would take about two
minutes. That was not measured, and under load the pair runs past the limit.

.. table:: What the models found

   ================================================ ==========================================
   Finding                                          Rule taken
   ================================================ ==========================================
   A stream that asked again before its last grant   A requester holds one request and raises
   had been taken received a second grant for one    the next only after the grant. The RTL
   line (message model)                              asserts that every requester holds its
                                                     request until granted.
   With physical M0 served first on every line, M1   The same-bundle rule stays. With pairs in
   loses every line it shares with M0, so removing   both slot orders and the search against
   the same-bundle ordering rule went undetected at  the entries of the start of the cycle, a
   two entries (pipeline model)                      copy without the rule fails: the younger
                                                     store of a swapped pair wins the bank on
                                                     physical M0 and writes before the older.
   A copy of the pipeline model in which a killed    The kill gates the appends as it gates the
   access that would have waited still took its      allocation.
   place in the queues broke the queue invariant
   The pipeline model passes with either order of    The RTL appends the waiting head and then
   the appends in a cycle (the new accesses before   the older and the younger new access,
   the waiting head, or the waiting head first)      which wait a cycle in the stage.
   ================================================ ==========================================

Proofs
------

The formal job ``lsu`` (``dv/formal/lsu.sby``) checks the unit at two threads
of two credits (one replay and one holding entry each), two banks of two
lines and two return lanes. Each task checks one group of properties and
assumes the groups before it. The checks are bounded: every property holds
from every input sequence in the first 8 cycles after reset (7 for
``books`` and ``queues``, whose eighth cycle did not finish in 15 minutes
under load). Unbounded
proofs of the same groups on the queues ran out of the 1,800 seconds of
``make formal`` under a load average of about 50, and a bound of 20 cycles
had checked only 5 to 7 cycles of each group after five minutes. The same
checker runs in every LSU simulation of ``dv/tests/formal_lsu.list``, where
its properties are concurrent SVA at the build's full size.

.. table:: Tasks of the ``lsu`` job

   ========= ================================================================
   Task      What it checks
   ========= ================================================================
   books     the credits (free credits, valid entries and credits in the
             return register add up to the thread's credits), that an entry
             is taken only when free and freed once after its lines, that
             each line reaches its bank once and that the entry state
             follows the allocation and grant history
   queues    that the head, the ring window and the stage of every bank queue
             hold each live entry's line left on that bank exactly once and
             nothing else, that the lane queue holds exactly the entries
             that wait for a lane, and so that no queue holds more than
             every entry
   waits     that an entry waits for exactly its older conflicting entries of
             its thread with lines left, and that a head goes to the tail
             exactly then
   order     that no line is performed while an older access of its thread
             has a conflicting line left
   progress  that every queue head is granted or goes to the tail in each
             cycle in which no agent takes its bank by force and the lanes
             are not all claimed by replays, that the oldest open entry
             finishes in such a cycle once it heads all its queues, and the
             spacing of the agents' forced grants
   cover     that the proof reaches a full replay buffer, a forced grant over
             a queue head, a head sent to the tail beside a bank grant, three
             entries in one queue and a wait of 5 cycles (depth 12)
   ========= ================================================================

The proofs leave out the following:

* Unbounded proofs. A fault that needs more than 7 or 8 cycles after reset
  at this size is found only by the simulation tests.
* The replay bound itself. The job ``lsu_open`` states it for this size,
  but ``make formal`` does not run it, because the prover has not finished
  it. The bound follows from the steps above by the
  argument of Replay bound, and its assertion runs in every simulation.
* The stamp order. That every live entry's stamp is older than those of the
  entries allocated after it rests on the replay bound, which no task
  proves, so only the simulation checks it (``stamp_order``). The proofs
  make the stamp counter a free value in every cycle, so they hold
  whatever stamps the entries get.
* Data, which the LSU testbench's program-order memory model and the
  pipeline model check, and the performance counters, which need more
  entries than this size has and are cut out of the proof.
* Sizes above two threads, two credits and two banks. The queue depth is
  four places at this size.

Results
-------

The LSU testbench (``dv/unit/lsu/tb_lsu.sv``) drives M0 and M1 with random
addresses from all four threads every cycle, both DMA streams at full rate and
the host now and then. It checks every load and every DMA or host read against
a per-thread program-order memory model. At the end of each run it prints the
issue stalls (cycles in which a thread had no credit for its next access), the
wait of every replayed load from its EX2 to its landing report, and the
unit's counters. The testbench fails on wrong data or on counters that
disagree with the loads it saw, but not on a missed target, so you must read
the targets from its log.

The table below gives each line of ``dv/tests/lsu.list`` that measures the
targets (5,000 cycles each), first with the seed of its line as ``make test``
runs it, then as the worst of seeds 1 to 20 (``dv/run_seeds.sh DIR lsu_loads
1 2 ... 20`` and the same for each line). Each worst figure is taken over
the 20 seeds on its own, so the figures of one row can come from different
seeds, and seeds beyond these 20 can do worse. The longest wait is
``wait_max`` and the share within 3 cycles is ``wait_short`` over
``replays``, so both count replayed stores as well as loads. The testbench
times only the loads, so the 99th percentile is that of the replayed loads.

.. table:: Replay targets in the LSU testbench

   ============================= ============ ============ ================= ============
   Test and seeds                Issue stalls Longest wait 99th percentile   Within 3
                                                           of the loads      cycles
   ============================= ============ ============ ================= ============
   Target                        0            12           3                 99%
   ``lsu_loads``, seed 3         0            7            5                 96.79%
   ``lsu_loads``, worst          0            13           6                 95.98%
   ``lsu_half_stores``, seed 3   0            7            5                 96.79%
   ``lsu_half_stores``, worst    0            13           5                 95.92%
   ``lsu_random``, seed 1        0            5            3                 98.79%
   ``lsu_random``, worst         0            8            4                 97.75%
   ``lsu_pairs``, seed 3         0            6            4                 97.40%
   ``lsu_pairs``, worst          0            8            5                 96.03%
   ============================= ============ ============ ================= ============

Every line misses the 99% target with its own seed. Over the 20 seeds,
``lsu_random`` meets it on seeds 7, 9, 10, 13 and 20 and the other three
lines meet it on none. ``lsu_loads`` and ``lsu_half_stores`` also miss the
12-cycle limit with seed 2, on which 5 replays wait over 12 cycles and the
longest waits 13. No run had an issue stall. The 99th percentile of the
loads is 3 cycles on 9 of the 20 seeds of ``lsu_random`` and over 3 on
every other run.

A DMA stream that has lost cycles does not go ahead of new accesses,
because that departs from the order of Bank arbitration. The unused banks
of new accesses are not left to the agents, because that would put the
order search and ``kill_i`` into the DMA and host grants, which are outputs.

The top-level replay cases (``kern_replay``, ``kern_replay_full``,
``kern_replay_tail`` and their small and filed lines) and their figures are
given in the README's replay waits table.

Causes of long replay waits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level testbench carries a wait monitor (``dv/tb/gj_wait_mon.sv``)
that follows every replay entry from its EX2 to the grant of its last line,
or to its lane claim for a load, and gives every cycle of the wait one cause.
It reads the unit's grant, queue, entry and agent signals and changes no RTL.
An entry with two lines left takes the cause of the first line that was not
granted in that cycle. Its window starts at the clear of the performance
counters.

.. table:: Causes of one waiting cycle

   ================================== ==============================================================
   Cause                              The cycle counts here when
   ================================== ==============================================================
   forced DMA grant                   a DMA stream at its starvation bound took the bank
   forced host grant                  the host at its bound took the bank
   unforced DMA or host grant         an agent took the bank without force, which can happen only
                                      while the head ahead goes to the tail
   older replay of the bank           the bank served the head of its queue, an entry older than
                                      the waiting one
   younger replay ahead in the queue  the same, with a younger head, which is ahead because the
                                      waiting entry went to the tail earlier
   new access                         a new access took the bank (in EX2 the access of physical M0)
   missing lane                       the entry, or the head ahead of it, had its banks but no lane,
                                      or a forwarded load waits for a lane
   order wait                         the entry waits for an older entry of its thread (in EX2, it
                                      is placed behind one), or the head ahead does and the bank
                                      stays idle
   other                              none of the above
   ================================== ==============================================================

At the end of ``kern_replay_full`` the monitor prints the cycles of every
wait over 3 cycles by cause, loads and stores apart. The test fails when the
causes do not add up to those waits, when a wait differs from the entry's own
wait count, when the number of loads that waited over 3 cycles differs from
the one that the loss and landing reports give, or when the monitor's counts
of waits of 1 to 3, 4 to 12 and over 12 cycles differ from the replay
counters. ``kern_replay`` makes the same checks against the counters. A copy
of the monitor that drops the order-wait cycles after EX2 failed
``kern_replay_full_small`` with seed 2 on the sum.

``kern_replay_full`` and ``kern_replay_full_small`` run random vector
traffic on every thread beside an inbound and an outbound DMA stream at full
rate, with the streams' line buffers. The table below gives the waiting
cycles of the replayed loads that waited over 3 cycles, for seeds 1 to 4 of
each build (``dv/run_seeds.sh DIR kern_replay_full 1 2 3 4`` and the same
for ``kern_replay_full_small``). Forced host grants, missing lanes and other
causes took no cycle of these loads in any run.

.. table:: Waiting cycles of the loads over 3 cycles in ``kern_replay_full``, by cause

   ================================== ====== ====== ====== ====== ====== ====== ====== ======
   Cause                              L1     L2     L3     L4     S1     S2     S3     S4
   ================================== ====== ====== ====== ====== ====== ====== ====== ======
   older replay of the bank           545    998    165    1,344  186    966    293    571
   forced DMA grant                   176    290    81     409    84     275    131    233
   new access                         16     14     5      32     11     34     9      14
   order wait                         15     24     0      39     6      19     0      0
   younger replay ahead in the queue  1      3      0      0      0      5      0      0
   unforced DMA or host grant         0      1      0      0      0      1      0      0
   all causes                         753    1,330  251    1,824  287    1,300  433    818
   loads over 3 cycles                167    285    59     390    69     297    102    187
   of all replayed loads              2.12%  3.53%  0.69%  4.45%  0.90%  3.39%  1.09%  1.98%
   over 3 without own forced cycles   0.95%  1.87%  0.09%  2.29%  0.16%  1.50%  0.18%  0.55%
   ================================== ====== ====== ====== ====== ====== ====== ====== ======

L is the large build and S the small one, and the number is the seed. Over
the eight runs, older replays of the bank take 72.4% of the loads' 6,996
waiting cycles, forced DMA grants 24.0%, new accesses 1.9% and order waits
1.5%. The stores that waited over 3 cycles share out alike (71.8%, 23.6%,
1.6% and 2.7% of 7,259 cycles).

Older replays lead in every run. In such a cycle the bank serves the head of
its queue, so the bank does useful work and the wait comes from the load
that the traffic and the DMA put on the banks. Forced DMA grants are second.
Under the order of Bank arbitration, the bank grant itself decides only the
cycles lost to new accesses and lanes, about 2% of the loads' waiting
cycles, so a change to the grant alone cannot meet the target. The last row removes each load's own
forced cycles from its wait and still leaves more than 1% of the loads over
3 cycles in three of the eight runs (L2, L4 and S2). It does not count the
forced grants that delayed the entries ahead of a load, so fewer forced
grants would gain more than the row shows.

Directed tests
--------------

``lsu_directed`` (``+mode=directed``) places accesses straight into EX2. A
conflict is forced by leaving a replay entry of another thread on the bank in
the cycle of the access under test, and the test fails unless the access then
takes a replay entry.

.. table:: Directed cases

   ========================== ===================================================================
   Case                       What is driven
   ========================== ===================================================================
   Replayed store, then load  A store that loses its bank to physical M0, followed in the next
                              cycle by a load of the same bytes, of two bytes further on, of a
                              word inside it, or a load one idle cycle later
   Wrap over the top          Unaligned vector stores and loads at ``dmem_bytes - 6`` and at
                              addresses above the memory size, once with line 0 lost to a replay
   Same-bundle order          Store and load, load and store, two loads and two stores of one
                              thread in one bundle, in both slot orders and three overlaps, with
                              physical M0's first line lost, then a read back of both lines
   Load after a granted store A store that completes in EX2, or that loses its bank and is
                              granted one cycle later, followed one or two cycles after its
                              grant by a load of the same bytes, of two bytes further on or of
                              a word inside it. The commit trace must show the store's write
                              in the cycle after its grant.
   Forwarding from a granted  A store that loses its bank, followed in the cycle its entry is
   store                      granted by a load it contains (which must forward and not
                              replay) or a load past its bytes (which must replay)
   Kill under a replay grant  A store or load entry granted in a cycle in which its thread's
                              new bundle is killed. The entry must complete and the killed
                              store must not write. Then a store that loses its bank in the
                              cycle it is killed, which must take no entry and never write.
   Split unaligned access     An unaligned load or store whose second line loses its bank to
                              a replay, with a younger overlapping access of the same thread in
                              the same bundle or in the next one. The second line must be
                              granted one cycle after the first, and a younger store must write
                              only after it.
   Lane-only load beside a    Stores of threads 2 and 3 queue on banks 2 and 3 until a store of
   kill on the other slot     thread 0 and one of thread 1 are granted together, so that the four
                              loads placed behind them take every lane in one cycle. In that
                              cycle M0 carries a load or store of thread 0 and M1 a word load of
                              thread 1 that forwards from a held store, and exactly one of the
                              two threads is killed. A killed access must take no lane and
                              return its credit in EX2. A live load must report its loss, land
                              in the next cycle and return its data three cycles later. Every
                              cycle's credits, landing reports and lane returns of both threads
                              are compared with these rules.
   Entries filling            One thread issues two vector accesses every bundle into one bank
                              for 400 cycles with both DMA streams and the host on that bank.
                              The test fails unless the thread runs out of credits and every
                              access completes.
   ========================== ===================================================================

The message model's counterexample (a requester asking again before its grant
is taken) is covered by a check in every test: a DMA or host grant with no
request held is an error, and every granted read must return exactly once.
In the fill case the requesters lose to the threads and then ask again in the
cycle after each grant.

``lsu_kill_faults`` adds faulting accesses and kills to random traffic. The
top 4 KB of each thread's span is read-only and other threads' spans are
closed, and 3% of accesses get an odd address. The testbench applies the
fault rules itself and kills a thread's bundle whenever an access faults, as
the commit logic does, and kills 5% of the other bundles at random.
``lsu_reset`` resets the unit twice under traffic and checks that the replay buffers empty and the lanes, read returns and
credit returns stay quiet in reset.

Known limits
------------

* The replay targets are missed in the LSU testbench (see Results).
* Synthesized alone at 2.5 ns, the unit with the oldest-first search
  missed timing by 434.5 ps to 600.3 ps (``make -f syn/units/units.mk
  UNIT=lsu``), on paths from the thread of the M1 request into the age bits
  of a new entry and into the bank write data, and its small-build layout
  missed setup by 164.7 ps on the same-cycle credit return.
  ``syn/units/README.rst`` gives the figures. The replay queues remove the
  search, the age matrix and the same-cycle return. With the new accesses
  staged in front of the rings and the wait flags formed from registers,
  the unit run misses by 444.8 ps (232,921 µm²), on a path from the thread
  of the M1 request through the order search, the new-access grants and the
  allocation into the part-line mask register of a bank
  (``u_entries.part1_mask_q``). That register has since been moved behind
  registered slot flags, and the change has not been through the unit run,
  so the unit's timing is not closed.
* At most one entry that waits only for a lane claims a lane per cycle.
* The order check of a new entry that waits for an older entry is covered by
  the random tests only. A fault that drops that wait for new entries passed
  ``lsu_directed`` on the oldest-first search, because oldest-first grants on
  a shared bank kept the two in order unless the older entry itself waited
  for a third one.
* The entry payload (72 entries of 512 bits) is held in flip-flops, read
  through 72-way multiplexers by the eight bank ports, the four lanes and the
  two forwarding reads. The RAM macros of the PDK have one read port, too
  few to hold it.
* The group of 18 entries of a thread does not start at a power of two, so
  the entry number is a sum of the group base and the local index. Every
  array that such a number reads, and every queue ring that a pointer reads,
  is padded with constant places to the next power of two, so that no read
  can pass its end.
