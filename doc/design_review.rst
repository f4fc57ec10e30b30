Design review
=============

The architecture plan was reviewed before design work by readers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added six more
cases (SR-1 to SR-6), and a review of the later changes to the replay
buffer, the DMA and protection added five (RC-1 to RC-5), a review of the
DMA's line buffers added RC-6 and RC-7, and a review of
the replay queues added RC-8 and RC-9. Each row gives the failing case, its severity, the fix
and the test or run that covers it. Tests are lines of ``dv/tests/*.list``
and run under ``make test``. Timing runs name their own make target.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An unaligned M0 load loses its first line while an M1 store of the
       same bundle to the second line is granted, so the load later returns
       the store's bytes. The mirror case lets an M1 load read bytes from
       before an older M0 store.
     - High
     - Encoded M0 is older than M1. When M0 does not take effect in full and
       they overlap, M1 waits behind it in the replay buffer or takes M0's
       data when M0 is a covering store.
     - ``top_dr1_slot_order``, ``top_small_dr1_slot_order``, LSU unit tests
       in ``dv/tests/lsu.list``
   * - DR-2
     - A load's bank loss arrives after its consumer at exactly latency 4
       passed its check, so the consumer takes the old register. A multiply's
       consumer one bundle later is not interlocked either.
     - High
     - Readiness is evaluated in IS from scoreboard state registered at the
       end of the previous cycle, including the loss reports.
     - ``top_dr2_lost_load``, ``issue_directed``
   * - DR-3
     - The guard predicate was read a cycle before a latency-1 compare reached
       the bypass, so if-converted code stalls or uses a stale predicate.
     - High
     - The guard is an EX1 operand served by the bypass.
     - ``top_dr3_compare_guard`` (zero stall cycles), ``scalar_guard``
   * - DR-4
     - Loop counts stepped at align, ahead of commit, so an interrupt in a
       buffered loop returns with a wrong count.
     - High
     - A committed loop copy is stepped at commit and every redirect reloads
       the front end from it.
     - ``sys_irq_loop_end``, ``sys_run_control``, ``top_control_ops``
   * - DR-5
     - One return lane and both-or-neither grants of unaligned accesses put
       the 99th percentile replay wait near 16 cycles.
     - High
     - Four return lanes claimed at grant, each line arbitrated on its own.
     - ``kern_replay``, ``lsu_random``, ``lsu_loads``, ``lsu_half_stores``
       (the 99th percentile target is missed, see the README's replay
       waits table)
   * - DR-6
     - Read-merge-write partial stores held a bank for two cycles.
     - High
     - Banks have a byte write mask.
     - ``common_ram_1rw_bank_macro``, ``lsu_half_stores``
   * - DR-7
     - The free-entry check at issue ignored accesses before EX2, so a loss
       could find no entry.
     - High
     - Replay entries are credits taken at issue and returned when the access
       leaves EX2 or its entry frees.
     - ``top_dr7_replay_fill``, ``issue_directed``, ``lsu_pairs``
   * - DR-8
     - The write-after-write rule stalled a 1-cycle move three bundles after
       a latency-3 readout to the same register.
     - High
     - A destination is ready when the pending write to it lands strictly
       before the bundle's own write.
     - ``top_dr8_mac_move_waw``, ``issue_directed``
   * - DR-9
     - The loop buffer held 32 packets, fewer than 32 bundles when bundles
       straddle packets.
     - Medium
     - One bundle per entry, filled from the align output.
     - ``fetch_unit_1`` to ``fetch_unit_3``
   * - DR-10
     - IS and EX2 came to about 2.2 to 2.6 ns by gate count against 2.5 ns.
     - Medium
     - Both stages are synthesized and timed on their own. Results and misses
       are in the README.
     - ``make -f syn/units/units.mk UNIT=issue``, ``UNIT=fetch``,
       ``UNIT=lsu``
   * - SR-1
     - Two loads to one register in consecutive bundles. The first loses its
       bank after the second has issued, lands after it and leaves the older
       value.
     - High
     - A load's destination stays unresolved until its EX2 outcome is known,
       and a younger write to it waits until then.
     - ``issue_directed``
   * - SR-2
     - A taken branch inside a loop body realigns the loop-end bundle and
       steps the front end's count twice, so the loop ends early.
     - High
     - Every redirect, taken branches and interrupt returns included, reloads
       the front end's loop copy from the committed copy.
     - ``top_sr2_branch_in_loop``, ``sys_irq_loop_end``
   * - SR-3
     - One Gold generator shared by all threads and not tracked by the
       scoreboard mixes two cells' sequences.
     - High
     - The Gold state is a per-thread register, tracked by the scoreboard,
       written at commit and readable as control registers.
     - ``top_gold_ops``, ``vector_large``, ``kern_gold``
   * - SR-4
     - A single thread issuing two memory operations a bundle stalls at its
       first conflict, because its eight credits are all in flight.
     - Medium
     - Sixteen credits per thread, so every access in flight can lose without
       a stall.
     - ``lsu_pairs``, ``top_dr7_replay_fill``
   * - SR-5
     - A thread waiting at a barrier cannot be interrupted or soft-reset, and
       a late release makes it wait for a round nobody joins.
     - High
     - A waiting barrier, semaphore take or WAIT is withdrawn without commit,
       and the thread sleeps at that bundle, so an interrupt, halt or soft
       reset takes it and withdraws its arrival.
     - ``sys_barrier_sleep``, ``sys_sem_barrier``, ``sys_wait_irq``
   * - SR-6
     - Sixteen-beat write bursts with 20 to 200 cycles of response latency
       and eight writes in flight cannot keep 90% of beats busy.
     - Medium
     - The longest burst is a channel register field (reset value 16 beats,
       up to the 4 KiB boundary). The target is met with long bursts.
     - ``dma_perf``, ``dma_perf_small``, ``kern_dma``
   * - RC-1
     - With 8 credits a thread, a thread that issues two loads in every
       bundle holds all 8 between IS and EX2. When one access loses its bank
       to a forced DMA grant, the next bundle, which depends on nothing,
       waits for the replay.
     - High
     - Each thread keeps 8 replay entries for losing accesses and 10 more
       for its accesses between IS and the registered credit return, 18
       credits in all.
     - ``top_lsu_stream``, ``top_small_lsu_stream`` (no credit stall while
       fewer than 8 accesses wait; the case reaches at most 2 waiting loads)
   * - RC-2
     - Random unaligned vector addresses on M0 and M1 every cycle ask for
       about 3.9 lines a cycle, and both DMA streams at full rate add two
       more, about 0.74 of the 8 banks. A queueing estimate puts the 99th
       percentile replay wait near 9 cycles, and the replay test ran one
       inbound DMA stream only.
     - High
     - None in the design, because the 8 banks are fixed. The target is
       measured under its full conditions and the miss is listed.
     - ``kern_replay_full``, ``kern_replay_tail`` and their small and
       filed lines. They miss the 99% target in both builds and the
       12-cycle limit in the large build (the README's replay waits table).
   * - RC-3
     - All write bursts of a channel share one AXI ID, so write responses
       return in order and each burst waits for the slowest one before it.
       Sixteen-beat bursts keep about 58% of write beats busy under 20 to
       200 cycles of latency.
     - High
     - A write burst's ID is its write slot, so responses complete in any
       order. The burst counts stay, and the DMA chapter gives the bound that
       8 write bursts in flight set for each row length.
     - ``dma_perf``, ``dma_perf_small``, ``dma_order``, ``dma_order_small``
       (16-beat writes reach 85.7% and 84.9%, listed as a miss)
   * - RC-4
     - A thread can program a DMA channel by MTCR to read or write any data
       memory, so its protection regions do not confine it.
     - Medium
     - A channel started by a thread checks every line of its streams
       against that thread's regions and stops with a protection error on a
       miss. Channels started over APB are not checked.
     - ``prot_dma_guard``, ``prot_small_dma_guard``, ``dma_prot``,
       ``dma_prot_small``
   * - RC-5
     - A kill in EX2 squashes up to four bundles of a thread. If their
       credits were not returned, the thread would run out and never issue a
       memory bundle again after it resumes.
     - Medium
     - Credits of killed accesses return from EX2 (a cycle later for an
       access that would have waited in an entry), and the scheduler refunds
       those of killed bundles in RD and EX1.
     - Assertion in ``gj_dsp`` that a thread with no memory access between
       IS and EX2 and an empty replay buffer holds all 18 credits, and the
       credit sum of every thread checked in every cycle by ``gj_credit_mon``,
       both in every top-level test; ``verif_fwd_credit_s84``,
       ``verif_small_fwd_credit_s93``, ``verif_kill_sweep_traffic``,
       ``verif_soft_reset_t0``
   * - RC-6
     - A transfer was complete when its last line was written. With lines
       written in any bank order, the first line of a transfer can still wait
       for a busy bank after the eighth is written, and the thread that waits
       for the event reads the old first line. Outbound, the event came before
       the W beats and their responses, and a stop for an error or a
       protection miss was reported while older lines still landed.
     - High (data)
     - Each channel counts its lines held in the two streams. A transfer
       completes, and a stop is reported, only when its last line has
       entered, its count is zero and its last burst has finished, which for
       an outbound transfer includes the last B response.
     - ``dma_held``, ``dma_held_small`` (first line held behind a bank taken
       in every cycle, later lines written first, memories checked at the
       event); ``dma_errors_held``, ``dma_prot_held``, ``dma_abort_held``
       and their small lines (stops with lines held); in every DMA unit test,
       each completion event checked against the memories and no line moved
       after its channel went idle; at the top level
       ``verif_dmabuf_first_line``, ``verif_dmabuf_error_stop`` and
       ``verif_dmabuf_prot_stop`` with their small lines (every byte checked
       against a copy of memory when the event rises or STATUS first reads
       not busy)
   * - RC-7
     - The starvation bound counted cycles in which a stream won no bank at
       all. A channel whose lines fall in banks 1 to 7 keeps the stream
       winning, so another channel's line for a busy bank 0 waits for the
       whole transfer. Outbound, a line held back by a busy bank starves the
       W channel, and a W stall counted toward a forced grant with nothing to
       request.
     - High
     - The bound counts only cycles in which the stream holds a line that
       still needs a bank and wins none, and the stream's oldest line is
       also given its bank after losing five cycles running.
     - ``dma_starve``, ``dma_starve_small`` (bank 0 taken in every cycle,
       channel 1 avoiding it and channel 2 needing it, then an outbound row
       with W beats busy measured, every line's wait checked); task
       ``bounds`` of ``dv/formal/dma_streams.sby``; bound assertions in
       ``gj_lsu_agents`` in every test; at the top level
       ``verif_dmabuf_starve_in`` and ``verif_dmabuf_starve_out`` with their
       small lines (the outbound pair fails on W beats busy, a known issue)
   * - RC-8
     - A queue head that waits for an older entry of its own thread held the
       whole bank queue, so another thread's replay behind it waited for that
       thread's dependence. A store behind 11 entries, a dependent unaligned
       load at the head of an empty bank's queue and a third thread's load
       behind it came to 12 cycles, and any forced grant passed the 12-cycle
       bound.
     - High
     - A head that must wait leaves the head and is appended at the tail in
       the same cycle (a third append port), so the oldest unfinished entry
       still reaches the head of each of its queues. The replay bound is
       derived again for the queues in the LSU chapter.
     - ``queue_head_wait``, ``queue_small_head_wait`` (every wait checked
       against 12 cycles); the bound assertion in ``gj_lsu_entries`` in
       every test
   * - RC-9
     - A queue sized from the 8 replay entries of a thread overflows when
       four threads pile their losses into one bank, because every entry of
       every thread can need the same bank.
     - Medium
     - Each queue holds every entry of the block (72 in the large build, 36
       in the small one).
     - Overflow assertion in ``gj_lsu_queue``, checked in every test; the
       ``queues`` task of the LSU proof (bounded at 7 cycles);
       ``queue_one_bank``, ``queue_small_one_bank`` (every thread's accesses
       on one bank)
