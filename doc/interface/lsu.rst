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

   ===================== ===== =========================================================
   Port                  Dir   Meaning
   ===================== ===== =========================================================
   ``mreq_i[1:0]``       in    memory requests in EX2 by physical slot
   ``mreq_data_i[1:0]``  in    store data (vector: whole width, scalar: bits 31:0)
   ``kill_i[t]``         in    thread t's bundle in EX2 faulted, same cycle
   ``regions_i``         in    protection regions of every thread
   ``mfault_o[1:0]``     out   misalignment or protection fault in EX2, independent of ``kill_i``
   ``mloss_o[1:0]``      out   new load that did not complete in EX2
   ``mland_o[3:0]``      out   replayed load that claimed lane n in this cycle
   ``lane_o[3:0]``       out   lane write ports, valid three cycles after the grant
   ``lane_data_o[3:0]``  out   lane data (scalar loads extended in bits 31:0)
   ``credit_ret_o[t]``   out   credits returned to thread t in this cycle
   ``replay_empty_o[t]`` out   thread t holds no entry (registered)
   ``dma_wr_*``          in/out DMA inbound line write, granted in the request cycle
   ``dma_rd_*``          in/out DMA outbound line read, data two cycles after the grant
   ``host_*``            in/out host line access, read data two cycles after the grant
   ``perf_clear_i``      in    clears ``perf_o``
   ``perf_o``            out   replay counters
   ===================== ===== =========================================================

Scalar ``size`` is 0 for a byte, 1 for a half and 2 for a word. The value 3
is taken as a word.

Faults
------

A request with ``valid`` and ``exec`` set raises ``FaultMisalign`` when a
vector address is odd or a scalar address is not aligned to its size.
Otherwise it raises ``FaultData`` unless its first and last byte addresses,
each taken modulo the memory size, both lie in an enabled region of the
thread that grants read (loads) or write (stores). A request with ``exec``
low never faults.

Pipeline
--------

.. table:: Timing of one line access granted in cycle g

   ===== ===============================================================
   Cycle Work
   ===== ===============================================================
   g     EX2: protection, arbitration, bank request, lane claim, entry update
   g+1   EX3: bank data, merge with the entry's or the store's bytes
   g+2   EX4: rotate into register order, extend scalars
   g+3   lane write port valid, register file written at the end
   ===== ===============================================================

Data for a line that a load receives before its last line is written into
its entry in g+1. The entry's other line is granted at g+1 at the earliest,
so its merge in g+2 always sees the first line.

Bank arbitration
----------------

Each bank is granted to one requester per cycle in this order:

#. a DMA stream or the host that has reached its starvation bound (DMA write
   stream, then DMA read stream, then host),
#. replay entries, oldest first over all threads,
#. new accesses, physical M0 first,
#. the DMA write stream, the DMA read stream and the host.

A DMA stream that has lost three cycles running wins on the fourth, and the
host wins after losing 15 cycles running. When both DMA streams reach their
bound on one bank in the same cycle, the read stream waits one more cycle.
Each line of an unaligned access is arbitrated on its own.

A new access requests its banks even when it will be placed behind an older
entry or killed, and a load that gets no lane keeps its banks without using
them. This keeps ``kill_i`` and the ordering checks out of the arbitration
path. The cost is an unused bank cycle, which the other requesters of that
bank see as a loss.

Return lanes
------------

A load claims a lane in the cycle its last line is granted. Replayed loads
claim lanes oldest first, then new loads with physical M0 first. A load that
gets no lane drops every grant it received in that cycle and tries again. A
new load that is killed in EX2 still counts against the lanes of that cycle,
so a new load on the other slot can miss a lane because of it.

Replay buffer
-------------

Every thread has ``MemCredits`` (16) entries, and all of them are alike. A
new access that does not complete in EX2 takes a free entry of its thread.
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
  every such entry.
* An entry requests banks only when none of the entries it waits for has a
  line left to do.

A forwarded load still needs a lane. When it gets none, it takes an entry
that holds its data and waits only for a lane.

Credits
-------

``credit_ret_o[t]`` counts, for the current cycle, every new access of
thread t that leaves EX2 without an entry (completed, forwarded, killed or
``exec`` low) and every entry of thread t that is freed. Because a thread
holds as many credits as it has entries, a losing access always finds a free
entry. An assertion checks this.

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
   ``bank_conflicts``   bank cycles with more than one requester
   ==================== =====================================================

The counters are updated one cycle after the event.

Protocol models
---------------

Two Murphi models in ``model/`` check the replay protocol at two threads, two
banks, two-entry buffers, two lines and one DMA stream (``make model``).
``model/README.rst`` says what each covers and leaves out.

.. table:: What the models found

   ================================================ ==========================================
   Finding                                          Rule taken
   ================================================ ==========================================
   A stream that asked again before its last grant   A requester holds one request and raises
   had been taken received a second grant for one    the next only after the grant. The RTL
   line (message model)                              asserts that every requester holds its
                                                     request until granted.
   With physical M0 served first on every line, M1   The same-bundle rule stays, because it
   loses every line it shares with M0, so removing   matters once M0 waits behind an older
   the same-bundle ordering rule went undetected at  entry, which needs a third entry and
   two entries (pipeline model)                      more shapes than the models hold.
   ================================================ ==========================================

Results
-------

The LSU testbench drives M0 and M1 with random vector addresses from all four
threads every cycle, both DMA streams at full rate and the host now and then,
and checks every load and DMA or host read against a per-thread program-order
memory model. The figures below come from ``make test`` (tests
``lsu_loads`` and ``lsu_half_stores``, 5,000 cycles each). Replay waits are
counted from the access's EX2 to the grant of its last line.

.. table:: Replay targets in the LSU testbench

   ================= ============ ============ ================= =============
   Traffic           Issue stalls Longest wait 99th percentile   Target
   ================= ============ ============ ================= =============
   all loads         0            7            4                 0, 12, 3
   half stores       0            7            5 (loads only)    0, 12, 3
   ================= ============ ============ ================= =============

The 99th percentile misses the specification's limit of 3 cycles. No change
to the arbiter has been tried yet.

Known limits
------------

* The directed tests of a replayed store followed by a same-thread load, an
  unaligned load that wraps over the top of memory, the same-bundle order
  with a forced conflict on M0's first line and a thread filling its entries
  have not been written. The random tests cover these patterns only by
  chance (the ``lsu_pairs`` test puts both accesses of a bundle near one
  address).
* Faults, ``kill_i`` and reset under traffic are not yet driven by the
  testbench.
* An assertion bounds every replay at 64 cycles. This bound has not been
  derived.
