Decode, scoreboard and scheduler
================================

Decode (``gj_dec``) turns each thread's aligned bundle into one ``gj_op_t``
per encoded slot, checks the bundle's legality and holds it in the thread's IS
register until it issues. Its scoreboard decides every cycle whether the IS
bundle may issue. The scheduler (``gj_sched``) then merges the ready bundles
of all threads onto the eight slots and registers them as the RD stage.

Ports
-----

.. table:: Ports of ``gj_dec`` (T is ``Cfg.threads``)

   ==================== ====== ================================ ==========================================================
   Port                 Dir    Type                             Meaning
   ==================== ====== ================================ ==========================================================
   ``bundle_i``         in     ``gj_fe_bundle_t [T]``           aligned bundle per thread, held until taken
   ``bundle_ready_o``   out    ``logic [T]``                    registered, high when the thread's DE entry is empty
   ``redirect_i``       in     ``gj_redirect_t [T]``            flushes the thread's DE and IS entries
   ``kill_i``           in     ``logic [T]``                    not used, a killed write simply lets its entry count out
   ``is_ops_o``         out    ``gj_op_t [T][8]``               decoded IS bundle on its encoded slots
   ``is_info_o``        out    ``gj_binfo_t [T]``               record of the IS bundle
   ``is_ready_o``       out    ``logic [T]``                    IS bundle valid with every operand ready, from registers and the LSU's reports
   ``issue_i``          in     ``logic [T]``                    the IS bundle leaves IS this cycle (``take_o``)
   ``mloss_i``          in     ``gj_mdest_t [2]``               new loads that lost in the last cycle's EX2
   ``mland_i``          in     ``gj_mdest_t [4]``               replayed loads granted a lane in the last cycle
   ==================== ====== ================================ ==========================================================

.. table:: Ports of ``gj_sched``

   ==================== ====== ================================ ==========================================================
   Port                 Dir    Type                             Meaning
   ==================== ====== ================================ ==========================================================
   ``is_ops_i``         in     ``gj_op_t [T][8]``               IS bundles from decode
   ``is_info_i``        in     ``gj_binfo_t [T]``               their records
   ``is_ready_i``       in     ``logic [T]``                    their readiness
   ``take_o``           out    ``logic [T]``                    combinational, the thread's bundle leaves IS this cycle
   ``run_i``            in     ``logic [T]``                    the control unit lets the thread issue
   ``redirect_i``       in     ``gj_redirect_t [T]``            clears the control block, no issue in that cycle
   ``ctl_release_i``    in     ``logic [T]``                    clears the control block
   ``kill_i``           in     ``logic [T]``                    no issue in that cycle, refunds credits of RD and EX1
   ``credit_ret_i``     in     ``logic [T][4]``                 credits returned by the LSU this cycle, from a register
   ``share_i``          in     ``logic [T][8]``                 minimum bundles per 256-cycle window
   ``wait_bound_i``     in     ``logic [T][8]``                 cycles of waiting before the thread ranks late
   ``rd_op_o``          out    ``gj_op_t [8]``                  registered operations in RD on physical slots
   ``rd_info_o``        out    ``gj_binfo_t [T]``               registered record of each thread's issued bundle
   ``perf_o``           out    ``gj_sched_perf_t``              registered events, one cycle after the cycle they count
   ==================== ====== ================================ ==========================================================

Hand-over from the front end
----------------------------

Each thread has two entries, DE and IS. A bundle that arrives while IS is
empty or issuing is decoded straight into IS, so a thread that issues every
cycle takes one bundle every cycle. Otherwise the raw bundle waits in DE and
is decoded when IS frees. ``bundle_ready_o`` is high exactly when DE is empty,
so it never depends on ``issue_i`` in the same cycle. A bundle offered in a
redirect cycle is not taken.

``issue_i`` of decode is the scheduler's ``take_o``, which is high when the
thread's bundle is placed, even in a cycle in which ``kill_i[t]`` drops it.
A killed bundle therefore leaves IS but never reaches RD. Every kill halts its
thread until a redirect flushes DE and IS, so the bundles behind it never
issue either way. This keeps the late kill away from the IS and DE register
enables.

Decoded operations
------------------

Every operation of a legal bundle appears on ``is_ops_o[t][slot]`` for its
encoded slot, with ``valid`` high and the raw ``d``, ``a``, ``b`` and ``c``
fields of the word. ``thread``, ``pc`` and ``next_pc`` come from the bundle.
The source fields follow the architecture's operand ownership. A source field
whose enable is low reads 0, and so does ``imm`` for a format without an
immediate.

.. table:: Immediates in ``imm``

   ======================================== ==========================================
   Operations                               ``imm``
   ======================================== ==========================================
   S I-format, V2 shifts, VROT, VEXT,       bits 7:0, sign-extended
   M I-format loads and stores, AADDI
   MOVI                                     bits 12:0, sign-extended
   MOVSH                                    bits 12:0, zero-extended
   BR, BRL                                  bits 17:0, sign-extended
   MFCR, MTCR, SEMTAKE, SEMGIVE, BARRIER,   bits 7:0, zero-extended
   EVENT, VRD
   LOOP                                     bits 10:0 (end offset), zero-extended
   LOOPI                                    bits 15:0 (count and end offset), zero-extended
   ======================================== ==========================================

LOOP reads its count register ``{d[2:0], a[4:3]}`` as ``sa``.

The bundle record sets ``ctl`` when any operation is a control operation of
the C table. BRL is counted as one, although the ISA lists a latency for its
link write, because it branches and younger bundles must not issue behind it.
``num_mem`` counts the loads and stores of M0 and M1. A fault record has
``num_ops``, ``num_mem`` and ``ctl`` at 0 and no valid operation, so it needs
no slot and no credit.

Illegal bundles
---------------

A bundle with any of these faults is turned into a record with
``fault = FaultIllegal``. A fault from the front end is passed on unchanged
and takes precedence.

* two operations name one slot,
* two operations write one register, counting post-updates, the Gold state
  (GGEN, GINIT, GJMP and MTCR to GOLDX1 or GOLDX2) and writes to P0,
* an undefined operation code of the slot's table,
* a register field out of range: vector fields 16 or above, accumulator,
  address, modifier and predicate fields (sources included) 8 or above,
* a post-update mode of 3,
* a VRD shift above 39,
* level 3 in LOOP or LOOPI,
* eight words without a stop bit.

A field that the operation does not use as a register is not checked.

Scoreboard
----------

The scoreboard keeps, for each thread and each register the thread can write
(32 scalar, predicates P1 to P7, 8 address, 8 modifier, 16 vector,
8 accumulator and the Gold state), the number of cycles until the latest
pending write lands, a load flag and a replay flag. A write of latency L
issued in cycle p lands in cycle p+2+L. With R the remaining cycles in the
cycle q of the check, the IS bundle is ready when every item below holds.

.. table:: Readiness rules

   ================================================ ==================================================
   Item                                             Ready when
   ================================================ ==================================================
   source read in EX1                               R <= 2 and no replay pending
   accumulator of VMAC, VMSU, VMACS, VMSUS,         R <= 4 and no replay pending
   the complex accumulates, and VRD's source
   destination written with latency L               R <= L + 1, no replay pending, and the
                                                    pending write is not a load issued in q-3 or later
   ================================================ ==================================================

The LSU reports a loss and a landing from registers, one cycle after the
event. ``mloss_i`` in p+4 reports a load that lost in its EX2 cycle (p+3).
The destination counts as waiting for a replay from p+4 on, so the report
already holds back the bundle checked in p+4. ``mland_i`` in g+1 reports a
replay granted in cycle g. It clears the mark and counts as R = 2 in g+1, so
the landing stays at g+3 and a consumer can issue in g+1. Latency-honoring
code therefore never waits, and a consumer of a lost load issues exactly one
cycle after its replay's grant. MFCR of GOLDX1 or GOLDX2 reads the Gold state
in EX1 through the Gold generator's bypass, so it follows the rule for a source
read in EX1. A killed bundle's entries are left to count out, also those of a
bundle taken from IS in the kill cycle.

Control registers other than the Gold state are not tracked. An MFCR of
STATUS can therefore miss a saturation flag that a VRD less than three
bundles older has not yet set.

Scheduler
---------

A thread's bundle is eligible when it is ready, ``run_i`` is high, the thread
is not blocked by a control bundle, it holds at least ``num_mem`` credits and
no redirect arrives in the same cycle. A bundle with ``ctl`` blocks its thread
from the next cycle. ``ctl_release_i`` or ``redirect_i`` in cycle r clears the
block, and the thread can issue again in r+1. When ``kill_i[t]`` is asserted
the thread issues nothing in that cycle. Its placed bundle still takes its
slots, and ``take_o[t]`` is high, but the RD valid bits of those slots and
``rd_info_o[t].valid`` stay low, and the bundle takes no credits.

Priority
~~~~~~~~

The scheduler ranks the threads in four groups:

1. urgent threads, which are late (eligible without issuing for at least
   ``wait_bound_i[t]`` consecutive cycles) or behind their floor pace,
2. threads behind their paced share,
3. threads with fewer than ``share_i[t]`` bundles in the current window that
   are not behind,
4. the rest.

Windows are aligned 256-cycle periods counted from reset, and a thread's
bundles are counted from the first cycle of each window. The ranking for
window cycle v (0 to 255) is made in the cycle before from the bundles
issued before cycle v, counting the thread at the top of the order in cycle
v - 1 as issued (below). For the first cycle of a window the count is zero.

The paced share spreads a thread's share over its window. A thread is behind
its paced share in cycle v when it has fewer than
floor(``share_i[t]`` x (v + 1) / 256) bundles. A thread that keeps to its
pace therefore issues at a steady rate and reaches its share in the last
cycle of the window. A share written in mid-window is paced in full from the
next window.

A thread's floor is min(``share_i[t]``, 256 / T) bundles per window, where T
is the number of threads, so the floor is at most 64 in the large build and
128 in the small one. A thread is behind its floor pace in cycle v when it
has fewer than min(floor, floor(floor x (v + T) / 256)) bundles, a pace that
runs T - 1 cycles ahead of a paced share of the floor. Ranking such a thread
with the late threads keeps its floor when other threads have short wait
bounds and are late in nearly every cycle. The lead matters when every
thread is urgent, because the rotation then gives a thread one turn in T
cycles, and a turn that finds the thread not yet behind is lost.

Within each group the order rotates by one thread every cycle, because a
fixed order would let threads 0 and 1 take turns forever while threads 2
and 3 wait. An urgent thread therefore reaches the top of the order within T
cycles. The order for a cycle is computed in the cycle before from that
cycle's counters, so a thread joins a group one cycle late. The ranking
counts the thread at the top of the current order as issued in that cycle,
because that thread either issues or is not eligible, and never ranks it
late in the next cycle.

Bundles are placed in priority order and a bundle is placed when all its slots
can be found. An operation whose slot of a twin pair (V0 and V1, M0 and M1,
S0 and S1) is held by a bundle above it moves to the other slot of the pair.
It keeps ``enc_slot``. A bundle is never split.

Readiness is the last input of placement to settle, because it waits for the
LSU's reports. The scheduler therefore works out the placement and the
steering for each of the 2^T patterns of eligible threads from the bundles
and the priority order alone, and the real pattern of eligible threads picks
one of them.

.. table:: Guarantees

   =========================================== ==============================================================
   Condition                                   Guarantee
   =========================================== ==============================================================
   bundle eligible in every cycle from c       issued no later than cycle c + ``wait_bound`` + T
   thread eligible in every cycle of a window  at least min(share, 256 / T) bundles in that window
   thread eligible in every cycle of a         at least its share in that window
   window, load of a thread alone at most 256
   every thread eligible in every cycle of a   every thread issues at least its share in that window
   window, load at most 256
   =========================================== ==============================================================

The first two rows hold for every setting. The load is the sum over the
threads of max(``share``, ceil(256 / (``wait_bound`` + 1))), plus 3 for each
thread. A thread that has issued its share still comes back by its wait
bound, which costs up to about 256 / (``wait_bound`` + 1) cycles of a window,
and the 3 per thread covers the rotation and the cycle of lag in the
ranking. While every thread is eligible, a thread's returns by its wait bound
fall in the cycles of its own share, so the load counts the larger of the
two. When other threads pause, one of them can reach its share early in the
cycles that the pauses leave and still come back by its wait bound for the
rest of the window, while a paused thread catches up on its floor ahead of
the eligible one. The load of a thread alone therefore counts both, as the
sum over the threads of ``share`` + ceil(256 / (``wait_bound`` + 1)), plus 3
for each thread.

The last three rows hold in a window in none of whose cycles the shares or
wait bounds were written, and not in the window that starts at reset,
because the paces reset to zero rather than to their values for a window's
first cycle. The shares reset to 0, so software writes them after reset in
any case.

The margin is not proved. Two cycle models of the ranking with one bundle
per cycle, kept outside the repository, give the figures below, each setting
from four drawn start states. The first, with every thread eligible, met
every share and every floor with 3 per thread in 17,621 drawn settings at
four threads and 6,000 at two threads, and every share with 2 per thread in
4,000 settings at four threads, so the margin of 3 is not known to be tight.
The second copies the RTL's ranking and matched the simulator in every cycle
of 7.2 million. With the other threads pausing, it missed the eligible
thread's share by up to 3 bundles in 5 of 64,000 windows whose load was at
most 256, and in none of 96,000 windows at four threads and 48,000 at two
threads whose load of a thread alone was at most 256.

For example, shares of 60, 110, 20 and 40 with wait bounds of 16 give a load
of 242, and shares of 230 and 20 with wait bounds of 16 in the small build
give 256, so both are covered by the last row. Their loads of a thread
alone are 306 and 288, so the third row does not cover them. Shares of 253,
1, 1 and 1 with wait bounds of 16 give a load of 313, and shares of 60, 110,
20 and 40 with wait bounds of 5, 16, 6 and 4 give 271. Neither is covered,
because the threads above their shares take back more cycles by their wait
bounds than the window leaves. Shares of 64, 0, 0 and 0 with wait bounds of
16, 1, 1 and 1 give a load of 460, so only the first two rows apply, and
thread 0 still issues its floor of 64.

Every test checks the first row. ``issue_share`` checks the second row in
every window of every setting it runs. It checks the fourth row in every
window in which every thread was eligible, for a setting whose load is at
most 256, and the third row for every thread eligible throughout a window,
for a setting whose load of a thread alone is at most 256. Its settings are
growing shares with wait bounds of 255, the two covered examples above, the
shares of 64, 0, 0 and 0 (128 and 0 with wait bounds of 16 and 1 in the
small build), and three kinds of drawn setting. The first keeps the load at
most 256. The second puts threads with wait bounds of 0 to 3 and no share
beside threads with wait bounds of 16 to 255 and shares of at least 256 / T,
and the third is the same with shares under 256 / T. Two settings of the
first kind drawn to a load of a thread alone of at most 256, one more of the
first kind and one of the second kind are run with all threads but thread 0
paused now and then. The formal job ``dv/formal/sched_share.sby`` states the last row for two
threads at shares of 186 and 64 with wait bounds of 3, but the prover has
not finished it (``dv/formal/README.rst``).

Credits
~~~~~~~

A thread starts with 18 credits (``MemCredits``). An issued bundle takes
``num_mem`` of them, ``credit_ret_i`` adds its count at the clock edge, and
``kill_i[t]`` adds back the memory operations of the thread's bundles in RD
and EX1. The LSU returns those of the killed bundle in EX2 a cycle later,
from the same register as every other return.

Events
~~~~~~

``perf_o`` shows each event one cycle after the cycle in which it happened:
``bundle[t]`` and ``ops[t]`` for an issue, ``sb_stall[t]`` for a valid IS
bundle of a running, unblocked thread that is not ready, and
``credit_stall[t]`` for a ready bundle of a running, unblocked thread that
lacks credits.

Assertions
----------

Both units check at run time that a thread issues only a ready, eligible
bundle, that issued bundles use disjoint physical slots and keep their size,
that every steered operation lands on its encoded slot or its twin, that the
credits never exceed 18, that an urgent eligible thread issues within T
cycles, and that loss and landing reports match a pending load.

Verification
------------

The testbench in ``dv/unit/sched`` drives ``gj_dec`` and ``gj_sched``
together. It builds bundles from its own table of the ISA, models the
front end, the commit logic and the LSU (losses, replays, credits and kills),
and keeps a reference scoreboard with absolute landing cycles written from the
rules above. Every cycle it compares the decoded IS bundle field by field,
``is_ready_o`` with the reference, every issue with the eligibility rules and
the RD registers with the issued bundles, and it checks the wait bound. Each
test is run by ``make test`` in both builds.

.. table:: Tests in ``dv/tests/issue.list``

   ======================= ======================================================================
   Test                    Contents
   ======================= ======================================================================
   ``issue_directed``      DR-2 load loss with a consumer and a writer at latency 4, a multiply
                           consumer one bundle later, DR-8 at distances 0 to 4 in both orders,
                           two loads to one register with the first losing, every illegal kind,
                           two stores a bundle until the credits run out (DR-7)
   ``issue_random_1``,     30,000 cycles of random bundles on every thread with random ``run``,
   ``issue_random_2``      control bundles, kills, fault records, losses and slow replays
   ``issue_honor``         latency-honoring random code on each thread alone
   ``issue_share``         full bundles on every thread, with shares and wait bounds and with
                           rotation only
   ``issue_small_*``       the same in the small build
   ======================= ======================================================================

.. table:: Results of ``make test``

   ================================================ ==========================
   Measure                                          Result
   ================================================ ==========================
   DR-8 stall cycles, readout then move, d = 1 to 4 2, 1, 0, 0
   DR-8 stall cycles, move then readout             0 at every distance
   Scoreboard stalls of latency-honoring code       0 in 3,000 cycles per thread
   Issue of a lost load's consumer                  one cycle after the grant
   ================================================ ==========================

Timing
------

The issue stage is synthesized with ``gj_dec`` and ``gj_sched`` together by
``make -f syn/units/units.mk UNIT=issue``, with the port budgets in
``syn/units/README.rst``. The priority order, the urgency flags and the events
are registered, and decode registers a bundle's legality beside it and
applies it at the IS output.

The longest paths start at the LSU's loss and landing reports, which pass
readiness, placement and the issue decision before they reach the IS
register enables and the RD registers. Each stage of that path is built to
keep the reports last. Decode splits a report's register into its group of
eight and its place in the group, and the scoreboard forms every check of the
IS bundle from its registers before a report decides it. A register in
replay waits only for its landing report, and a register out of replay only
for a loss, so each report passes one gate per register ahead of the AND of
all registers. The scheduler works
out the placement for every pattern of eligible threads in advance, as
described above. Decode merges the operations of a slot and the writes of a
register with OR reductions, which synthesis builds as trees, where a running
assignment over a loop stays a chain that the late issue decision can enter.

The last run (``UNIT=issue``) meets 2.5 ns with 24.2 ps to spare, on the
path from ``mland_i`` through readiness and placement into ``rd_valid_q``.
Decode's own group meets with 53.6 ps to spare.

Throughput with four threads
----------------------------

The ``kern_smt`` line of ``dv/tests/kernels.list`` (seed 1), which
``make test`` runs, measures each kernel alone and then all four together. The four threads issue 4.103 operations per
cycle over 20,015 cycles, against 3.200 for the best kernel alone (the
equalizer), a ratio of 1.282. The specification asks for at least 1.6, so
the target is not met.

.. table:: Operations per cycle measured by ``kern_smt``

   ======================== ====================
   Run                      Operations per cycle
   ======================== ====================
   FIR alone (thread 0)     2.819
   Equalizer alone (1)      3.200
   Gold alone (2)           1.900
   Butterfly alone (3)      2.445
   All four together        4.103
   ======================== ====================

Where the cycles go
~~~~~~~~~~~~~~~~~~~

The split below was taken in the same run by an issue monitor that was bound
into the top for this analysis and is not kept in the repository. It counts
every cycle in which all four threads were running (52,587 cycles, warm-up
included) and gives the first reason that holds for each thread.

.. table:: Share of cycles per thread in the four-thread run

   ================================== ======= =========== ======= ==========
   State of the thread's IS bundle    FIR     Equalizer   Gold    Butterfly
   ================================== ======= =========== ======= ==========
   Issued                             34.5%   31.0%       44.1%   32.1%
   Absent (front end)                 4.1%    0.5%        0.7%    0.7%
   Blocked behind a control bundle    2.9%    0.3%        0.5%    0.4%
   Not ready (scoreboard)             0.0%    0.0%        0.0%    0.0%
   Slot conflict on V0 and V1         34.9%   43.8%       0.0%    27.9%
   Slot conflict on M0 and M1         21.3%   17.1%       17.8%   7.9%
   Slot conflict on V2                2.3%    7.3%        36.9%   30.9%
   ================================== ======= =========== ======= ==========

.. table:: Slot occupancy in the four-thread run

   ====== ====== ====== ====== ====== ====== ====== ======
   V0     V1     V2     M0     M1     S0     S1     C
   ====== ====== ====== ====== ====== ====== ====== ======
   75.5%  75.5%  81.8%  90.8%  85.8%  0.1%   0.0%   1.6%
   ====== ====== ====== ====== ====== ====== ====== ======

Every cycle in which a thread waited for a packet came within 12 cycles of a
redirect (a LOOP or LOOPI set-up is released by one) or within 8 cycles of a
loop back-edge taken outside the loop buffer. None was left that a lost
request on the program memory port would explain. Every eligible bundle that
was not placed shared a slot resource with the bundles that issued, so
placement and steering missed no legal merge.

Limit set by the kernels
~~~~~~~~~~~~~~~~~~~~~~~~

The slot mix of each kernel was counted over the bundles it issued in the
four-thread run. Twin slots are counted as one resource of two.

.. table:: Slot use per bundle

   =========== ============== ================== ========= ========= =====
   Kernel      Ops per bundle Bundles per cycle  V0 and V1 M0 and M1 V2
                              alone
   =========== ============== ================== ========= ========= =====
   FIR         3.85           0.73               1.81      1.98      0.03
   Equalizer   3.31           0.97               1.91      1.19      0.20
   Gold        1.98           0.96               0.00      0.99      0.98
   Butterfly   2.73           0.90               0.89      0.86      0.97
   =========== ============== ================== ========= ========= =====

A linear program gives the most operations per cycle that these mixes allow.
It lets every cycle take any set of bundles, one per thread at most, whose
slots fit, and holds each thread to its own rate alone and to its own mix. The
result is 4.54 operations per cycle, a ratio of 1.42. Counting slots only on
average over the run, without packing bundles cycle by cycle, the limit is
5.03 (1.57). The bounds stay the same when every thread may issue a bundle
every cycle. Both are under the specification's 1.6, so the target cannot be
reached with these kernels on the eight slots of the ISA, whatever the
scheduler does. The design reaches 90% of the first bound.

The FIR and the equalizer use both V0 and V1 in nearly every bundle, so at
most one of them issues in a cycle. Gold and the butterfly both use V2 in
nearly every bundle, with the same effect. M0 and M1 are the next limit
because the FIR uses both. A trial scheduler that picked, each cycle, the
rotation placing the most operations reached 4.123
operations per cycle on ``kern_smt``, so the rotating order is not what
limits throughput. That trial ran on a copy of ``gj_sched`` and was not
adopted. Reaching 1.6 would need kernels with another slot mix or a change of
the slot set, such as a second V2 or a third M slot.
