Design review
=============

The architecture plan was reviewed before design work by readers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added six more
cases (SR-1 to SR-6). Each row gives the failing case, its severity, the fix
and the test or run that covers it, named as ``make`` target and test name.

.. table:: Review findings

   ===== ==================================================================== ======== ===================================================================== =====================================
   ID    Failing case                                                         Severity Fix                                                                   Covered by
   ===== ==================================================================== ======== ===================================================================== =====================================
   DR-1  An unaligned M0 load loses its first line while an M1 store of the   High     Encoded M0 is older than M1. When M0 does not take effect in full     see the test table below
         same bundle to the second line is granted, so the load later                  and they overlap, M1 waits behind it in the replay buffer or takes
         returns the store's bytes. The mirror case lets an M1 load read               M0's data when M0 is a covering store.
         bytes from before an older M0 store.
   DR-2  A load's bank loss arrives after its consumer at exactly latency 4   High     Readiness is evaluated in IS from scoreboard state registered at     see the test table below
         passed its check, so the consumer takes the old register. A                   the end of the previous cycle, including the loss reports.
         multiply's consumer one bundle later is not interlocked either.
   DR-3  The guard predicate was read a cycle before a latency-1 compare      High     The guard is an EX1 operand served by the bypass.                     see the test table below
         reached the bypass, so if-converted code stalls or uses a stale
         predicate.
   DR-4  Loop counts stepped at align, ahead of commit, so an interrupt in    High     A committed loop copy is stepped at commit and every redirect         see the test table below
         a buffered loop returns with a wrong count.                                   reloads the front end from it.
   DR-5  One return lane and both-or-neither grants of unaligned accesses     High     Four return lanes claimed at grant, each line arbitrated on its       see the test table below
         put the 99th percentile replay wait near 16 cycles.                           own.
   DR-6  Read-merge-write partial stores held a bank for two cycles.          High     Banks have a byte write mask.                                         see the test table below
   DR-7  The free-entry check at issue ignored accesses before EX2, so a      High     Replay entries are credits taken at issue and returned when the      see the test table below
         loss could find no entry.                                                     access leaves EX2 or its entry frees.
   DR-8  The write-after-write rule stalled a 1-cycle move three bundles      High     A destination is ready when the pending write to it lands strictly   see the test table below
         after a latency-3 readout to the same register.                               before the bundle's own write.
   DR-9  The loop buffer held 32 packets, fewer than 32 bundles when          Medium   One bundle per entry, filled from the align output.                  see the test table below
         bundles straddle packets.
   DR-10 IS and EX2 came to about 2.2 to 2.6 ns by gate count against         Medium   Both stages synthesized and timed as soon as they exist.             see the test table below
         2.5 ns.
   SR-1  Two loads to one register in consecutive bundles: the first loses   High     A load's destination stays unresolved until its EX2 outcome is       see the test table below
         its bank after the second has issued, lands after it and leaves               known, and a younger write to it waits until then.
         the older value.
   SR-2  A taken branch inside a loop body realigns the loop-end bundle and  High     Every redirect, taken branches and interrupt returns included,       see the test table below
         steps the front end's count twice, so the loop ends early.                    reloads the front end's loop copy from the committed copy.
   SR-3  One Gold generator shared by all threads, not tracked by the        High     The Gold state is a per-thread register, tracked by the scoreboard,  see the test table below
         scoreboard, mixes two cells' sequences.                                       written at commit and readable as control registers.
   SR-4  A single thread issuing two memory operations a bundle stalls at    Medium   Sixteen credits per thread, eight replay entries and eight holding   see the test table below
         its first conflict, because its eight credits are all in flight.              entries, so every access in flight can lose without a stall.
   SR-5  A thread waiting at a barrier cannot be interrupted or soft-reset,  High     A waiting barrier, semaphore take or WAIT is withdrawn without       see the test table below
         and a late release makes it wait for a round nobody joins.                    commit, and the thread sleeps at that bundle, so an interrupt or
                                                                                       halt saves the bundle's own PC.
   SR-6  Sixteen-beat write bursts with 20 to 200 cycles of response        Medium   Measured, see the test table below.                                   see the test table below
         latency and eight writes in flight cannot keep 90% of beats busy.
   ===== ==================================================================== ======== ===================================================================== =====================================
