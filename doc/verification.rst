Verification
============

The block is verified by self-checking SystemVerilog testbenches that drive
it through its ports with bus-functional models, as a user of the block
would. The top-level testbench (``tb_top``) loads programs and data through
the host port, starts threads through APB, waits for every thread to halt
and reads the data memory back. Every thread is also run alone on the
reference model, a sequential transaction-level model of the instruction
set, and the two results must agree however the threads interleave. The
hardest units (front end, issue stage, scalar unit, AGU, vector units,
load-store unit, DMA, host port and control unit) also have testbenches of
their own. Formal proofs cover ordering, ownership, loss and progress at
small sizes, and planted faults check that the tests notice a broken line of
RTL.

Every test starts the design from random register state and runs with the
design's assertions on. The measured results are in the README, each with
the command that measured it.

Environment
-----------

.. table:: Testbench components

   ===================== ============================== ================================================
   Component             File                           Contents
   ===================== ============================== ================================================
   AXI4 memory           ``dv/bfm/gj_axi_mem_bfm.sv``   DMA subordinate at either width, random ready on
                                                        AW, W and AR, random gaps on R and B, 20 to 200
                                                        cycles per burst, SLVERR or DECERR on a chosen
                                                        range, responses of different IDs out of order
   AXI4 host             ``dv/bfm/gj_axi_host_bfm.sv``  64-bit manager with INCR, WRAP and FIXED bursts,
                                                        narrow strobes and random BREADY and RREADY
   APB4 manager          ``dv/bfm/gj_apb_bfm.sv``       read and write tasks that return PSLVERR
   Interrupt sources     ``dv/bfm/gj_irq_bfm.sv``       pulses on ``irq_i`` by task or at random
   Assembler             ``dv/tb/gj_asm_pkg.sv``        one encoding function per operation class,
                                                        bundle builder, packing into fetch packets
   Reference model       ``dv/model/gj_ref_pkg.sv``     one thread per object, commit trace and memory
                                                        image
   Vector generator      ``dv/model/ref_vectors.py``,   py3gpp Gold sequences and NumPy fixed-point
                         ``dv/model/kernels.py``        results, written under ``build/`` when a test
                                                        starts
   Program generator     ``dv/gen/gj_gen_pkg.sv``       random latency-honoring schedules from fixed
                                                        seeds
   Trace monitor         ``dv/tb/gj_trace_mon.sv``      commit-trace collection and comparison per
                                                        thread
   Load-store monitors   ``dv/tb/gj_lsu_mon.sv``,       commit cycles, bank writes, lane writes, loss
                         ``dv/tb/gj_fwd_mon.sv``,       and landing reports, kills and credit stalls
                         ``dv/tb/gj_credit_mon.sv``
   ===================== ============================== ================================================

Every bus model checks its handshakes with concurrent assertions: payloads
hold while valid waits for ready, the APB access phase follows a single
setup cycle, and no handshake signal is unknown outside reset. The memory
model also flags INCR bursts that cross 4 KiB, illegal WRAP lengths, beats
wider than the bus and strobes outside the beat.

Running
-------

Each line of ``dv/tests/*.list`` names a test, its file list, its top
module, a seed and plusargs. You run one line with::

   dv/run_tests.sh --one build/test "LINE"

or the simulator hook directly::

   tools/sim.sh NAME dv/tb/tb_top.f tb_top SEED build/dv/NAME +test=CASE +seed=N

The top-level plusargs are ``+test=`` (the case), ``+seed=`` (the generator
seed) and ``+max_cycles=`` (the cycle watchdog, 2,000,000 by default). The
small build is selected at compile time with ``+define+GJ_SMALL``.
``dv/run_seeds.sh`` runs one list line over several seeds.

``make test`` runs every line in the simulator, ``GJ_TEST_JOBS`` at a time
(one per core by default), each with one simulation thread and one build
thread, and prints a verdict per line and the totals. A line listed in
``dv/known_issues.txt`` with its reason still runs, and its failure is
reported as known without failing the target. A known line that passes is
reported too.

``make coverage`` runs every line again in Verilator with line, branch and
cover point coverage, as ``dv/coverage/README.rst`` describes, and fails
under 90% of lines or branches or on any cover point not hit.

``.ci/run`` installs the packages it needs, runs ``make -j3 lint`` and then
the other targets, and prints the time and exit status of each. On four
cores or more, ``make formal`` and then ``make mutants`` run beside
``make test``, ``make elab`` and ``make coverage`` with a quarter of the
cores as their job count, and their output lines start with ``[side]``.

A case package plugs in with one line in ``dv/tb/tb_top.f`` and one line in
``run_package_case`` in ``tb_top.sv``. Each case is reached through a static
method of a class of its package, because Verilator copies package tasks
into their callers and would otherwise compile the whole package as one
function.

Reference model and checks
--------------------------

The model runs one bundle at a time. All operations of a bundle read their
sources first, memory accesses then take effect in encoded slot order (M0
before M1), and register writes follow. A bundle that breaks a bundle rule,
runs past program memory, lies outside every execute region, or holds a
misaligned or unpermitted access writes nothing and stops the thread with
the fault code of the ISA chapter. The model does not predict the cycle
counter, the DMA control registers or interrupt timing.

A top-level case passes when, for every thread it starts:

* the trace monitor saw exactly the model's bundle PCs and, per register,
  exactly the model's values in the model's order (P0 writes dropped),
* the halt cause read over APB matches the model,
* every data memory byte that the case loaded or that any thread's model
  wrote reads back as expected through the host port,
* the case's own checks pass (figures, windows reached, status registers).

Registers are compared per thread in program order, so the result does not
depend on how the scheduler merged the threads. Threads use disjoint data
regions unless a case synchronizes them. Accumulators and the Gold state are
not traced, so programs read them out into vector registers and store them.
Every program starts by writing every register that it later reads, because
the design starts from random state. Interrupt handlers own a fixed set of
registers (R24, R27 to R29 and A5), keep a counter in memory and log every
EPC, and their bundles are left out of the comparison.

The random generator tracks, per register, the number of the thread's own
bundles until it may be read or written again, and picks only free
registers. A guarded forward branch takes the larger count of its two paths,
and a counted loop is drained at both ends. Address registers A0 to A3 are
fixed bases, A4 a circular buffer of 256 bytes, A5 a bit-reversed walk used
for byte accesses only (the reverse carry would misalign wider ones), A6 a
linear walk and A7 the dump pointer.

Unit testbenches
----------------

.. table:: Unit testbenches

   =========== =============================== =================================== ===============================================
   Unit        Testbench                       Lines                               What it checks
   =========== =============================== =================================== ===============================================
   common      ``dv/unit/common/``             ``common.list``                     FIFO, round-robin arbiter, reset synchronizer
                                                                                   and the RAM wrappers with their macro models
   front end   ``dv/unit/fetch/tb_fetch.sv``   ``fetch.list``                      random programs through the host port, align,
                                                                                   loop buffer playback and loop counts against a
                                                                                   fetch model, redirects, faults (fetch chapter)
   issue stage ``dv/unit/sched/tb_issue.sv``   ``issue.list``                      readiness, merging, steering, share and wait
                                                                                   bound against a scoreboard and scheduler model;
                                                                                   no stall on latency-honoring code
                                                                                   (``issue_honor``)
   scalar, AGU ``dv/unit/scalar/``,            ``scalar.list``                     every scalar operation, bypass, guards, kills,
               ``dv/unit/agu/``                                                    control outcomes; every address form and
                                                                                   modifier, bit-reversed FFT walks, protection
   vector      ``dv/unit/vector/tb_vector.sv`` ``vector.list``                     MAC, readout, ALU, shuffle, reductions and Gold
                                                                                   generator against a vector model and py3gpp
   load-store  ``dv/unit/lsu/tb_lsu.sv``       ``lsu.list``, ``formal_lsu.list``   random and directed traffic against a
                                                                                   program-order memory model, replay waits,
                                                                                   forwarding, kills, faults, DMA and host agents,
                                                                                   reset in mid-traffic
   DMA         ``dv/unit/dma/``                ``dma.list``                        transfers, errors, aborts, bad descriptors,
                                                                                   registers, order, protection, reset, beats busy
                                                                                   (``dma_perf``); lines held in the streams' buffers
                                                                                   at a stop, an abort and a reset, a held first
                                                                                   line and a bank taken every cycle (``dma_held``,
                                                                                   ``dma_starve``, ``dma_*_held``); every event
                                                                                   checked against memory
   host port   ``dv/unit/host/``               ``dma.list`` (``host_*``)           directed and random bursts, program memory
                                                                                   packets and rate, reset in a burst
   control     ``dv/unit/ctrl/``               ``ctrl.list``                       run control, interrupts, semaphores, barrier,
                                                                                   register map, debug access
   =========== =============================== =================================== ===============================================

The unit chapters in ``doc/interface/`` describe each unit testbench's
phases. The block has one reset input, so each unit testbench resets its
unit alone in mid-traffic and checks an access in the first cycle after.

Top-level cases by feature
--------------------------

Each table gives the cases of one feature, their list and package, and what
they check beyond the checks above. Every list also has small-build lines
(``_small`` or ``small_`` in the name) unless the table says otherwise.

Instruction set
~~~~~~~~~~~~~~~

``dv/tests/top.list``, ``dv/tb/gj_tests_pkg.sv``.

======================== ================================================================================
Case                     What it runs
======================== ================================================================================
scalar_ops               every S-slot operation, compares, predicate logic, guards both ways, MFCR
control_ops              BR, BRL, JR, LOOP with counts 0 to 3, LOOPI, a two-level nest, loop count read
memory_ops               every load and store size, sign and zero extension, circular, bit-reversed and
                         linear post-update, unaligned vector access, an access over the top of memory
gold_ops                 GINIT, GGEN, GJMP, VSFLIP with generated bits, Gold state read back by MFCR
dr1_slot_order           M0 load over two lines with M1 store to the second line, and the mirror order,
                         while another thread loads from M0's first line every cycle
dr2_lost_load            a load that loses, with a consumer and a 1-cycle writer of its register at
                         distance 4, and a multiply consumer one bundle after the multiply
dr3_compare_guard        a compare guarding the next bundle, run alone, zero stall cycles expected
dr7_replay_fill          one thread with two memory operations a bundle to conflicting lines
dr8_mac_move_waw         VRD (latency 3) and VSPLAT (latency 1) writing one register at distances 1 to 4
cc_replay_store_load     a store that replays, then a load of the same line by the same thread
cc_wrap_top              unaligned vector load and store that wrap from the top of memory to address 0
sr2_branch_in_loop       a taken branch inside a loop body
random_alone             one thread, one memory operation a bundle, zero stall cycles expected
random_t1, _t2, _t4      random latency-honoring programs on one, two and four threads
======================== ================================================================================

``top.list`` also holds the checks without the design: ``bfm_selftest``
(the host manager into the memory model against a byte shadow, APB wait
states and PSLVERR, a reset in mid-burst), ``model_vs_numpy_*`` (the model
against py3gpp and NumPy for the vector operations) and ``cases_on_model_*``
(every case halts on the model without a fault).

Front end and loops
~~~~~~~~~~~~~~~~~~~

==================== ======================= =============================================================
Case                 List                    What it checks
==================== ======================= =============================================================
corner_loop_lengths  ``corner.list``         LOOPI bodies of 1 to 34 bundles starting on every word of a
                                             packet, counts 2 to 9, some set up by MTCR and entered in the
                                             middle by a branch
cov_loop_nest        ``cover.list``          nests of depth 1 to 3 with 3, 32 and 40-bundle bodies
cov_loop_regs        ``cov_holes.list``      loops set up by MTCR of the loop registers, as a handler
                                             restores them, then read back
sys_irq_loop_end     ``system.list``         loops of 1 to 3 bundles interrupted at 24 delays after a
                                             marker, so every bundle position is reached, large build only
prot_exec_straddle   ``prot.list``           a bundle of 2 to 8 words across an execute edge, below the top
                                             of program memory, and the fetch fault at PC 0 after the last
                                             word
==================== ======================= =============================================================

Issue, scoreboard and credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The credit cases kill thread 0 in EX2 many times while both of its memory
slots carry accesses to a hot bank that cannot be granted, and then require
that it issues at the rate its credits allow and ends with every credit
back. ``dv/tb/gj_credit_mon.sv`` records each kill with the two memory
requests of its cycle and the scheduler's credit stall reports.

====================== ======================= =============================================================
Case                   List                    What it checks
====================== ======================= =============================================================
sys_issue_share        ``system.list``         every thread runs a buffered loop of two bundles that each need
                                               V0 and V1 and store their CYCLE reading. Each thread's bundles
                                               in every window it is eligible throughout are held to
                                               min(ISSUE_SHARE, 256 / T), in every window with all threads
                                               eligible to its ISSUE_SHARE when the load is at most 256, and
                                               each wait to ``wait_bound`` + T, with no scoreboard or credit
                                               stall. The shares are 60, 110, 20 and 40, then 110, 40, 60 and
                                               20, at wait bounds of 16, and then 64, 0, 0 and 0 at wait
                                               bounds of 16, 1, 1 and 1. The small build runs 230 and 20 at
                                               16 and 16, then 128 and 0 at 16 and 1
credit_kill_storm      ``verif_credit.list``   kill loops with withdrawn BARRIER bundles and rounds ending in
                                               data, illegal and misaligned faults; a stretch on free banks
                                               with no credit stall; every credit back in a final round
credit_kill_debug      ``verif_credit.list``   kills by breakpoints, withdrawn SEMTAKE and SEMGIVE, host halt
                                               and resume
credit_kill_reset      ``verif_credit.list``   soft resets written 0 to 12 cycles after a BARRIER commit
                                               inside the kill loop
fwd_credit             ``verif_fwd.list``      full replay buffers, withdrawn semaphore bundles, interrupts
                                               while asleep, a fault with stores in flight, every credit
                                               back
top_lsu_stream         ``stream.list``         two loads a bundle beside an inbound stream; any credit stall
                                               while fewer than 8 accesses wait fails, and PERF_CREDIT must
                                               equal the scheduler's stall reports
queue_fill             ``verif_queue.list``    every thread issues two loads a bundle on two banks with both
                                               DMA streams on one of them; any credit stall while fewer than
                                               8 of a thread's accesses wait fails, and thread 0 must reach 8
                                               waiting and then stall
queue_one_bank         ``verif_queue.list``    every thread's overlapping loads and stores, some unaligned,
                                               and both DMA streams on one bank, every thread holding 8 or
                                               more waiting accesses at once
queue_head_wait        ``verif_queue.list``    a store and a dependent unaligned load of one thread behind
                                               its own stores, with another thread's loads losing on the
                                               same bank behind them; every wait within 12 cycles, and the
                                               other thread's replays land before the dependent load
queue_appends          ``verif_queue.list``    two losses of one bundle on a bank behind a waiting
                                               dependence, an unaligned store that loses both lines, and a
                                               load behind a store of its line; each reached every round
====================== ======================= =============================================================

``sys_issue_share`` takes a bundle's issue cycle as its CYCLE reading less
two, because MFCR reads CYCLE in EX1, and takes the windows to start where
CYCLE is a multiple of 256, since both count from the block reset. A thread
counts as eligible in every cycle from its fifth bundle, when the body plays
from the loop buffer, to its last loop bundle, and a wait is the number of
cycles from the cycle after the thread's previous issue to the issue. A
window is checked only when it starts at or after the CYCLE_LO value read
after the last write of ISSUE_SHARE and WAIT_BOUND, and both registers are
put back to their reset values after each run. The load is computed as the
issue chapter defines it.

The run at 64, 0, 0 and 0 with wait bounds of 16, 1, 1 and 1 has a load of
460, so only the floor is checked. Thread 0 must issue 64 bundles in every
window against three threads that rank late after one cycle. The small
build's run is at 128 and 0 with wait bounds of 16 and 1 (load 262).

The queue cases take each access's EX2 cycle, loss report, landing report
and bank writes from ``dv/tb/gj_queue_mon.sv``, and fail when a report
matches no access, an access never completes, or the longest wait differs
from WAIT_MAX. ``dv/tb/gj_credit_mon.sv`` also checks every thread's credits
in every cycle of every top-level case: the scheduler's free credits, the
thread's memory operations between IS and EX2, its valid replay and holding
entries and the credits in the LSU's return register must add up to the
thread's 18 credits. A copy of the RTL with one credit return forced to zero
(a deliberate test bug, not kept) fails this check.

Load-store unit and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~

The load-store cases compare every thread's trace, halt cause and every
loaded or stored byte with the model, and fail when a window that they need
was never reached.

==================== ======================= =============================================================
Case                 List                    What it runs
==================== ======================= =============================================================
lsu_store_load       ``lsu_top.list``        a load one and two bundles after a store that another thread
                                             or the DMA delays
lsu_forward_grant    ``lsu_top.list``        a load forwarded from a buffered store in the cycle that store
                                             is written
lsu_fault_kill       ``lsu_top.list``        an older store granted in the cycle in which a younger bundle
                                             of its thread takes a protection fault
lsu_split            ``lsu_top.list``        an unaligned access whose two lines are written in different
                                             cycles, with a younger overlapping store waiting
lsu_wrap_top         ``lsu_top.list``        unaligned accesses over the top of memory, both banks
                                             contended
lsu_slot_overlap     ``lsu_top.list``        M0 and M1 of one bundle overlapping in both orders
lsu_random           ``lsu_top.list``        same-thread store and load pairs on a few lines, every thread
                                             on the same banks, two DMA streams, six seeds
lsu_overload         ``lsu_top.list``        three threads and both DMA streams on one bank
lsu_host_starve      ``lsu_top.list``        every thread keeps one bank busy while the host writes and
                                             reads it; each beat may lose at most the host's bound
order_stress         ``verif_order.list``    loads and stores of every size within two lines of four bases,
                                             half going back to the previous access's bytes, one base
                                             wrapping the top of memory, both DMA streams on the same banks
kill_sweep           ``verif_kill.list``     a faulting store whose gap is swept so that an older store's
                                             grant lands in the kill cycle at every depth, alone and beside
                                             traffic
fwd_load_use         ``verif_fwd.list``      a load read one to seven bundles later by every reader kind,
                                             45% of loads replaying, every lane written in one cycle; with
                                             both DMA streams in ``_dma``
cc_replay_store_load ``top.list``            a replayed store followed by a same-line load
cov_load_pair        ``cover.list``          two loads to one register in consecutive bundles, the first
                                             lost
==================== ======================= =============================================================

The replay targets are measured by ``kern_replay`` (random vector loads and
stores of every thread beside one inbound DMA stream) and
``kern_replay_full`` (the same beside an inbound and an outbound stream for
over 20,000 cycles). Each fails on any issue-stall cycle, a replay wait over
12 cycles, or fewer than 99% of replays within 3 cycles. WAIT_SHORT counts
waits of 1 to 3 cycles, WAIT_MID 4 to 12 and WAIT_LONG the rest, so the 99th
percentile is within 3 cycles exactly when WAIT_SHORT holds at least 99% of
REPLAYS. ``kern_replay_full`` also prints the exact 99th percentile of the
replayed loads, from the loss report to the landing report of the same
thread and register.

``kern_replay_tail`` (``stream.list``, case ``dmabuf_replay_tail`` in
``dv/tb/gj_dmabuf_tests_pkg.sv``) measures the same targets under a short,
dense form of that traffic. Each thread works in its own sixteenth of the
data memory (16 KiB large, 8 KiB small) with two circular buffers of a
quarter of it. A6 steps up by 402 to 1,198 bytes (2 modulo 4) and A7 down
by an even 300 to 1,098 bytes, each from a random word offset. A thread
fills V0 to V15 from A6, then runs LOOPI 40 over 16 bundles, each an M0
load on A6, an M1 load on A7 (a store with probability 0.4) and a VADD, on
three distinct random registers, and at the end stores every vector
register. Channel 0 moves 4 rows of 64 beats inbound and channel 1 the same
outbound, with MAX_LEN 63 and 1 to 4 cycles of memory latency. The case
restarts a channel as soon as its STATUS reads not busy, with fresh bytes
on the far side, until every thread has halted. It fails when a restart
comes more than 30 cycles after the last STATUS read that showed the
channel busy, because the DMA would then run below the traffic's rate. It
reads the counters once every thread's replay buffer is empty
(``replay_empty_o``), and prints for each draw the replays, the count and
share within 3 cycles, WAIT_MID, WAIT_LONG, WAIT_MAX, ISSUE_STALL and the
share of cycles with an R or a W beat. It fails on any issue-stall cycle,
on a nonzero WAIT_LONG or a WAIT_MAX over 12, and on fewer than 99% of
replays within 3 cycles. It also fails when the wait bins do not add up to
REPLAYS, when the wait monitor's bins or longest wait differ from the
counters, when a thread's trace or area differs from its model alone, when
the DMA watch of the ``dmabuf`` cases finds a transfer's bytes wrong, when
a transfer moves other than 256 beats, or when DMA_BEATS differs from the
beats seen at the port.

``kern_replay_tail_filed``, ``kern_replay_tail_filed_long`` and
``kern_replay_tail_filed_small`` run the same case on filed draws 0, 1 and
2 of that traffic, which you select with ``+tail_filed=N`` (``+tail_filed``
alone selects draw 0). A filed draw replaces the drawn areas, buffer starts,
modifiers, loop bodies and DMA rows with constants held in the package,
while the memory latency, the data and the restart times still come from
the seed. Draws 0 and 1 are of the large build, with the inbound rows at
0x2000 and the outbound rows at 0x6000. Draw 2 is of the small build, with
the rows at 0x1000 and 0x3000. In every draw, thread 0's area wraps over the
top of the data memory. The case fails when a draw is run in the other
build, when a filed body does not parse or differs from the assembled one,
or when a draw's buffer lengths, steps or A7 start leave the ranges given
above.

A wait monitor (``dv/tb/gj_wait_mon.sv``) gives every cycle of a replay wait
its cause. ``kern_replay_full``, ``kern_replay`` and ``kern_replay_tail``
print its table and fail when the causes do not add up to the waits, or when
its counts disagree with the replay counters (and, in the first two, with the
loss and landing reports).

Protection
~~~~~~~~~~

==================== ======================= =============================================================
Case                 List                    What it checks
==================== ======================= =============================================================
prot_regions         ``prot.list``           a vector store across a hole between two regions faults with
                                             nothing written while another thread runs on; accesses across
                                             adjacent regions and at the top of memory
prot_readback        ``prot.list``           unaligned region bounds read back with the line bits forced
fwd_protection_*     ``verif_fwd.list``      every access size at every region edge, reached by offset,
                                             post-update or a base above the memory size, the other store
                                             of the faulting bundle not written
sys_fault_mac        ``system.list``         a data fault after VRD readouts in flight while other threads
                                             replay loads into one bank, large build only
sys_faults           ``system.list``         illegal bundle, misaligned load, fetch past program memory and
                                             a branch out of the only execute region, large build only
sys_vrd_shift        ``system.list``         VRD with shifts 40, 47, 63, 64 and 255 beside MOVI R5 faults as
                                             illegal with FAULT_PC, PC, SYS_CAUSE and the halt status of the
                                             control chapter, R5 and V1 read back unchanged through the debug
                                             registers, while shifts 0 and 39 commit and match the model
==================== ======================= =============================================================

DMA
~~~

==================== ======================= =============================================================
Case                 List                    What it checks
==================== ======================= =============================================================
dma_error_*          ``verif_dma.list``      SLVERR and DECERR on R and B at the first burst, first, middle
                                             and last of a later row and the last burst; the bursts issued
                                             against the descriptor, in-flight limits, bytes moved but the
                                             error beat, the event, a restart that completes;
                                             ``error_cross`` with the other direction running
dma_abort, _mtcr     ``verif_dma.list``      an abort through APB and by a thread's MTCR while the other
                                             direction, the threads and the host run, then a restart
dma_rules            ``verif_dma.list``      rows cut into bursts at 4 KiB and MAX_LEN, beat for beat,
                                             refused descriptors, PSLVERR on bad accesses
prot_dma_guard       ``prot.list``           a thread-started channel stops at the first line outside the
                                             thread's regions (causes 5 and 6); the same descriptors over
                                             APB complete
prot_dma_errors      ``prot.list``           error cause and address, the first error kept, registers
                                             cleared by a restart
prot_dma_beside      ``prot.list``           an error on one channel while another runs the other direction
prot_dma_beats       ``prot.list``           DMA_BEATS cleared by PERF_CTRL in a cycle with a beat
fwd_dma              ``verif_fwd.list``      four channels beside loads, DMA_BEATS equal to the memory
                                             model's beats
cov_dma_ends         ``cover.list``          decode and slave errors, a refused descriptor and aborts in
                                             both directions
sys_dma_thread       ``system.list``         a thread programs transfers with MTCR and sleeps on semaphores
                                             that the host frees on each event
kern_dma             ``kernels.list``        64 rows of 4 KiB (2 KiB small) in and back out with MAX_LEN 63;
                                             fails under 90% of beats busy in either direction
dmabuf_first_line    ``verif_dmabuf.list``   a transfer's first line held behind a bank that thread stores
                                             take every cycle, in and out, aligned and not; every byte in
                                             place when the event rises or STATUS first reads not busy, no
                                             burst waiting for B, nothing written afterwards
dmabuf_error_stop    ``verif_dmabuf.list``   R and B error responses with the first line held, the other
                                             direction running
dmabuf_prot_stop     ``verif_dmabuf.list``   an MTCR-started channel stopped at its sixth line with the
                                             first line held; earlier lines in place, none later written
dmabuf_starve_in     ``verif_dmabuf.list``   one bank taken every cycle, one channel avoiding it, another
                                             needing it; each line written within 64 cycles of its R beat
dmabuf_starve_out    ``verif_dmabuf.list``   64-beat outbound rows with that bank taken; fails under 90% of
                                             W beats busy
dmabuf_random        ``verif_dmabuf.list``   two inbound and two outbound transfers at once with random
                                             partial row edges, strides and burst lengths, beside random
                                             vector traffic
dmabuf_abort         ``verif_dmabuf.list``   an abort with lines held, then fresh transfers that complete
dmabuf_*_reset       ``verif_dmabuf.list``   a soft reset and a block reset with lines held, then fresh
                                             transfers that complete
==================== ======================= =============================================================

The ``dmabuf`` cases keep a copy of the data memory from the bank-write
trace and follow the DMA port beat by beat, so a transfer's end is checked
in the cycle its event or STATUS shows it.

``kern_dma`` reads DMA_BEATS and CYCLE_LO once the first sixteenth of the
beats has passed and again before the last sixteenth, so the first burst's
latency and the drain are outside the window. ``dma_perf`` in the DMA's unit
testbench measures the busy share for rows of 4, 8, 16 and 64 beats in both
directions against the bound that 16 reads and 8 writes in flight allow.

Host port
~~~~~~~~~

==================== ======================= =============================================================
Case                 List                    What it checks
==================== ======================= =============================================================
sys_host_bursts      ``system.list``         program and data memory through INCR, WRAP and FIXED bursts,
                                             narrow sizes and random strobes against a byte shadow, DECERR
                                             with zero data on unmapped addresses
corner_host_reads    ``corner.list``         reads of every size and many lengths at the first and last
                                             4 KiB page of both windows, DECERR beside them
==================== ======================= =============================================================

Control, interrupts and debug
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ======================= =============================================================
Case                   List                    What it checks
====================== ======================= =============================================================
sys_apb_regs           ``system.list``         reset value of every register, write and read-back of every
                                               field, read-only and W1C behavior, PSLVERR on undefined
                                               addresses and partial strobes
sys_run_control        ``system.list``         host halt, six single steps, resume and soft reset in mid-run
corner_step_busy       ``corner.list``         steps, halts and breakpoints of each thread while the others
                                               run; each step commits exactly the model's next bundle
sys_breakpoint,        ``system.list``,        every breakpoint, FAULT_PC, PC, SYS_CAUSE and ``event_o``, a
cov_breakpoints        ``cover.list``          resume past each
sys_irq_basic,         ``system.list``         a disabled line, a pulse taken once, IRQ_PENDING, STATUS after
sys_irq_multi                                  RTI, one edge on lines enabled in several threads
sys_sem_barrier        ``system.list``         a shared counter under one semaphore, a barrier of every
                                               thread with staggered arrivals
sys_wait_irq           ``system.list``         WAIT woken by a pending line with interrupts off and on
sys_barrier_sleep,     ``system.list``,        a thread asleep at a barrier or semaphore interrupted, soft
cov_sem_sleep,         ``cover.list``          reset or halted; the barrier completes only when both arrive
cov_stop_replays                               and halts and soft resets with replays waiting
dbg_regs, dbg_step     ``debug.list``          register reads and writes of a halted thread, steps
dbg_all_t*             ``debug_all.list``      every register word of every class of a thread halted in a
                                               buffered loop, compared with the model stepped to the same
                                               bundle, written, resumed and compared again
runctl_*               ``verif_runctl.list``   each run-control rule of the control chapter, with the write
                                               in each cycle of the drain (the chapter lists the seven cases)
randctl_commands       below                   random bursts of RUN_CTRL writes (several bits, halts and soft
                                               resets inside drains, steps onto control operations),
                                               semaphores, interrupts and breakpoints while every thread runs
                                               SEMTAKE, SEMGIVE, BARRIER, WAIT, HALT and faults; after each
                                               burst the state, halt reason and bound of the chapter, what a
                                               soft reset clears, one commit per step and nothing issued
                                               while halted; each run between restarts against the model,
                                               one thread with no command, eight seeds in
                                               ``verif_runctl_random.list``
====================== ======================= =============================================================

Resets
~~~~~~

The block has one reset input, and every unit is reset by its synchronized
copy, so at the top level a reset of one unit is a reset of the block. A
soft reset of one thread is the per-thread reset.

==================== ======================= =============================================================
Case                 List                    What it checks
==================== ======================= =============================================================
sys_reset_traffic    ``system.list``         block reset at three points of traffic on every port,
                                             handshakes low during reset and in the first cycle after, a
                                             host burst and an APB read presented during reset
sys_reset_pm_write   ``system.list``         block reset in the first to fifth program memory write cycle
                                             of a host burst and in the cycle after the sixth to tenth, at
                                             100, 500, 1000, 1500 and 1900 ps after the edge, with the
                                             threads fetching and a host read running; the memory's write
                                             address and data move only at a rising edge, and the whole
                                             memory reads back as the beats written before the reset over
                                             the old contents
block_reset          ``verif_reset.list``    block reset with every register away from its reset value,
                                             then a normal run
soft_reset_t*        ``verif_reset.list``    a soft reset of each thread while the others, both DMA
                                             directions and the host run
==================== ======================= =============================================================

Kernels and targets
~~~~~~~~~~~~~~~~~~~

Four signal-processing kernels run as hand-scheduled programs built with
the assembler in ``dv/tb/gj_kernels_pkg.sv``, each on its own thread with its
own code window and data region, repeating a pass over its data in a
level-0 loop. The schedules honor the declared latencies.
``kernels_on_model`` replays each kernel's executed bundles through a
latency checker on the model. Each kernel's output is compared with NumPy
fixed-point results, and the descrambling sequence with py3gpp.

============== ====== ============================================================ ================
Kernel         Thread Work per loop pass                                           Bundles per pass
============== ====== ============================================================ ================
FIR            0      16 complex outputs of a 32-tap filter                        37
equalizer      1      4x4 complex matrix times a vector on 16 subcarriers          20
gold           2      64 soft bits descrambled with GGEN and VSFLIP                4
butterfly      3      16 radix-4 butterflies with twiddle products                 13
============== ====== ============================================================ ================

``kern_smt`` runs each kernel alone and then all four at once, and fails
when the four together issue less than 1.6 times the operations per cycle of
the best kernel alone, over 20,000 cycles. The kernels need the large build.

Cover points
------------

The test plan's cover points are cover properties and covergroups in
``dv/cover/``. Each file holds one module that is bound into a unit, so a
testbench that contains the unit carries its points. ``make coverage``
compiles ``dv/cover/cover.f`` beside every testbench and then runs
``dv/cover/check.py``, which takes the list of points from the sources and
fails on any point that is not hit or is missing from the data. The
covergroups use plain crosses only, because Verilator ignores ``binsof``.

================================================ ============================================== =========================
Requirement item                                 Points (module)                                Case that hits it
================================================ ============================================== =========================
MAC and scalar-to-vector move on one register    ``dr8_move_one_after_readout``, ``_two_``,     top_dr8_mac_move_waw
                                                 ``_three_`` (sched)
replayed store, then a same-line load            ``cc_replay_store_then_load`` (lsu)            lsu_random, lsu_pairs
fault with older MACs in flight and replays      ``cc_fault_with_macs_and_replays`` (top)       sys_fault_mac
interrupt at the end of a buffered loop          ``irq_at_loop_end`` (thread),                  sys_irq_loop_end
                                                 ``redirect_while_playing`` (fetch)
unaligned load wrapping at the top of memory     ``wrap_load``, ``wrap_store`` (lsu)            lsu_directed, top_cc_wrap_top
slot order within a bundle                       ``bundle_store_then_load``,                    lsu_directed, lsu_pairs
                                                 ``bundle_load_then_store``,
                                                 ``bundle_store_then_store``,
                                                 ``bundle_older_load_lost`` (lsu)
lost load and its consumer                       ``dr2_consumer_of_lost_load`` (top)            top_dr2_lost_load
guard from the compare before                    ``dr3_guard_after_compare`` (sched)            top_dr3_compare_guard
interrupt in a loop                              ``irq_in_loop`` (thread)                       sys_irq_loop_end
return lanes                                     ``four_lanes``, ``unaligned_load_lost`` (lsu)  lsu_loads, lsu_pairs
partial stores                                   ``byte_store``, ``half_store`` (lsu)           lsu_random, lsu_pairs
credits                                          ``credit_stall`` (sched), ``bundle_one_lost``  top_dr7_replay_fill,
                                                 (lsu)                                          lsu_pairs
full loop buffer                                 ``dr9_full_body_buffered`` (fetch)             cov_loop_nest
two loads to one register                        ``sr1_lost_load_then_load`` (lsu)              cov_load_pair
taken branch in a loop body                      ``sr2_branch_in_loop`` (top)                   top_sr2_branch_in_loop
Gold state per thread                            ``sr3_gold_two_threads`` (sched)               random_t4
long bursts                                      ``sr6_long_read_burst``,                       kern_dma
                                                 ``sr6_long_write_burst`` (dma)
every fault cause                                ``cg_thread_halts.fault_cp`` (thread)          sys_faults, sys_fault_mac
every operation of every slot                    ``gj_cover_op.issued`` (sched)                 top_*_ops, top_random_*
twin steering of each pair, both ways            ``gj_cover_slot.steered`` (sched)              top_random_t2, _t4
replay sources and bank priority                 ``replay_load_lands``,                         lsu_random, lsu_loads,
                                                 ``replay_and_new_load_land``, the DMA and      lsu_pairs
                                                 host loss and forced-win points (lsu)
forwarding within a bundle and from the buffer   ``bundle_forward``, ``buffer_forward_load``    lsu_directed, lsu_pairs
                                                 (lsu)
unaligned accesses                               ``unaligned_load``, ``unaligned_store`` (lsu)  lsu_random, lsu_pairs
loop nesting 1 to 3, buffered and not            ``cg_loop_backs`` (fetch)                      cov_loop_nest
interrupts at loop ends and while asleep         ``irq_at_loop_end``, ``irq_asleep`` (thread)   sys_irq_loop_end,
                                                                                                cov_sem_sleep
single-step                                      ``step_from_halt``, ``step_in_loop``,          dbg_step, sys_run_control
                                                 ``cg_thread_halts.reason_cp`` (thread)
each breakpoint                                  ``breakpoint_0`` to ``breakpoint_3`` (thread)  cov_breakpoints
semaphore and barrier waits with withdrawal      ``cg_sleep_exits``, ``wait_woken``,            sys_sem_barrier,
                                                 ``wait_interrupted``, ``give_withdrawn``       sys_barrier_sleep,
                                                 (thread)                                       sys_wait_irq, cov_sem_sleep
each DMA error and abort                         error and abort points (dma, dma_chan)         cov_dma_ends,
                                                                                                sys_dma_error_event
each reset in mid-traffic, then a first access   reset points (lsu, dma, host, ctrl, thread)    lsu_reset,
                                                                                                sys_reset_traffic,
                                                                                                cov_stop_replays,
                                                                                                dma_reset, host_reset
debug access                                     ``debug_write_*``, ``debug_read_started``,     dbg_regs
                                                 ``debug_start_refused`` (ctrl)
================================================ ============================================== =========================

The load-store points use only the LSU's ports, so ``buffer_forward_load``
and ``cc_replay_store_then_load`` infer from the ports that a store of the
thread sits in the replay buffer and cannot tell which access holds the
entry.

Formal proofs
-------------

SymbiYosys proves, at small sizes, the properties that random simulation
reaches least reliably: ordering, exclusive ownership, nothing lost or
duplicated, and progress within a bound. Each job reads the RTL unchanged
through a property wrapper (``dv/formal/gj_<module>_props.sv``) that
instantiates the module, models its interface contract and states the
properties. The wrapper starts every proof in reset and then leaves
``rst_ni`` free, so resets in mid-operation are part of every proof.
``make formal`` runs every task through ``dv/formal/run.sh``, which fails on
any task that ends in anything but PASS, an undecided engine and a task past
``GJ_FORMAL_TIMEOUT`` (1,800 seconds) included.

The prover takes only immediate assertions and clocked ``assert property``
statements of one expression, so every property is one expression with reset
folded in, and history is kept in registers of the wrapper. Each wrapper
also states its properties as concurrent SVA under ``GJ_SVA``, and a
testbench per wrapper drives random legal traffic with a reset in
mid-traffic, runs both forms and the assumptions as assertions in the
simulator, and fails unless the corners that the properties speak about
were reached (``signoff.list``, ``formal_sva.list``, ``formal_lsu.list``).
Every job also has a cover task that must reach the wrapper's cover
statements, so a proof cannot pass only because its assumptions exclude all
traffic.

.. table:: Formal jobs

   ========= ================================================ ========== =========
   Job       Module and sizes                                 Engine     Bound
   ========= ================================================ ========== =========
   fifo      ``gj_fifo``, 3 and 4 entries of 4 bits           abc pdr    unbounded
   rr_arb    ``gj_rr_arb``, 3, 4 and 5 requesters             abc pdr    unbounded
   sched     ``gj_sched``, 4 threads, issue, credits, waits,  abc bmc3   12 cycles
             urgent group and share (``large_issue``)
   sched     ``gj_sched``, 4 threads, bundles in RD           abc pdr    unbounded
             (``large_rd``)
   sched     ``gj_sched``, 2 threads, all but the share       abc pdr    unbounded
             property (``small``)
   sched_sh  ``gj_sched``, 2 threads, shares 186 and 64,      abc pdr    unbounded,
             wait bounds 3, every property (``small_share``,             not finished,
             outside ``make formal``)                                    not run in CI
   ctrl      ``gj_ctrl``, 2 threads and 4 threads, with the   abc pdr    unbounded
             host on APB as a further requester
   dec_sb    ``gj_dec_sb``, 2 registers (one load target, one abc pdr    unbounded
             accumulator), up to 6 writes in flight to each
   dma       ``gj_dma`` in the small build, 2 active channels smtbmc     unbounded
             of the 8, single-beat bursts, all 16 read slots  bitwuzla
             and 8 write bursts
   lsu       ``gj_lsu``, 2 threads of 2 credits, 2 banks of   abc bmc3   7 or 8
             2 lines, 2 return lanes, 32-bit data                        cycles
   ========= ================================================ ========== =========

The verdict and time of each scheduler task, measured with
``dv/formal/run.sh --one build/formal sched TASK``, are in
``dv/formal/README.rst`` (section Scheduler job).

Properties
~~~~~~~~~~

========= ==================================================================
Job       Property
========= ==================================================================
fifo      ``count_o``, ``full_o`` and ``empty_o`` follow a reference queue,
          and ``data_o`` is its oldest word, so no word is lost, duplicated
          or reordered
rr_arb    the grant is one-hot or zero and goes only to requesters; a
          pending request is granted; a held request is passed over by at
          most N-1 grants to others
sched     a thread issues only when ready, running, not redirected, not
          blocked behind a control bundle and holding enough credits
sched     every issued bundle appears whole in RD on the next cycle, each
          operation once on its slot or its twin, and nothing else
sched     the credit count equals the thread's credits less those held in
          RD, EX1 and the LSU, counted from the ports
sched     a thread whose bundle stays issuable is issued within
          ``wait_bound + threads`` cycles
sched     a thread of the first rank group (at its wait bound or behind its
          floor pace) whose bundle stays issuable is issued within
          ``threads`` cycles
sched     a thread issuable in every cycle of a window issues at least its
          share in that window, from the second window after reset, when
          the shares and wait bounds keep to the issue chapter's conditions
ctrl      a semaphore has at most one owner, and SEM_FLAGS equals the owner
          model; SEMGIVE frees it whoever holds it
ctrl      SEMGIVE and BARRIER commit only with the replay buffer empty
ctrl      a BARRIER round completes exactly when the last member arrives,
          and a withdrawn arrival never releases a round; a released thread
          leaves the sleep in the next cycle
dec_sb    ``ready_o`` is high exactly when every operand's writes land by
          its reading cycle, every destination's earlier writes land
          strictly before the new one, and no load to a destination waits
          on a replay
dec_sb    writes to one register land in issue order, replays included
dma       read bursts in flight never exceed 16 and write bursts 8
dma       every burst is retired by exactly one response (write) or last
          beat (read), per channel
dma       a channel that is not busy has no burst in flight, and at most two
          bursts of a channel are accepted after an error or an abort
lsu       the credits, entries, queues (every live entry with a line left
          on a bank sits in that bank's queue exactly once, so no queue
          overflows), waits, order and progress of the replay queues, as
          the LSU chapter's section Proofs lists them
========= ==================================================================

Assumptions
~~~~~~~~~~~

The assumptions are the interface rules of each module and nothing else.

* ``gj_fifo``: no push while full, also with a pop in the same cycle, and
  no pop while empty. ``flush_i`` empties it at the clock edge and drops a
  push of the same cycle.
* ``gj_sched``: every valid operation carries its own thread and encoded
  slot, ``share`` and ``wait_bound`` stay constant after reset, the LSU
  returns only credits that have passed EX1 without a kill, and
  ``wait_bound`` is at most 3 in the proof (16 in the simulation test). At
  four threads no setting with wait bounds of 3 or less keeps to the share
  condition, and the bound of 12 cycles ends inside the first window, so
  the share property holds there without being exercised.
* ``gj_ctrl``: the control outcome names a thread of the build and belongs
  to a control bundle in that thread's EX2, no younger bundle of a thread
  enters RD while its control bundle is in EX1 or EX2, and APB keeps to its
  protocol. Interrupts, faults and the replay-empty flags are free.
* ``gj_dec_sb``: only a ready bundle issues, latencies are 1 to 4 with loads
  at 4, and loss and landing reports come only where a load can have them.
* ``gj_dma``: register writes and MTCR reach channels 0 and 1 only, every
  burst is one beat, and R and B responses come only for an ID with a burst
  outstanding. Ready signals, response timing, error responses and the bank
  grants are free.
* ``gj_lsu``: the proof starts in reset, requests come from threads 0 and
  1, no thread sends more requests than it has free credits, and a DMA
  stream or the host that loses a bank holds its request until granted.
  Addresses, kinds, kills, data and the stamp counter are free.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``sched``: at four threads the properties of issue, credits, waits, the
  urgent group and share are a bounded check of 12 cycles from reset, because the unbounded
  four-thread proof of every property did not finish within 3,600 s before
  the pacing. These properties alone were not tried without a bound. The
  check leaves out the end of the 256-cycle share window, counters near
  their limits and long runs of late credit returns, which the unbounded
  two-thread tasks cover at two threads. The RD properties are proved at
  four threads without a bound. The share property is not proved, because
  ``sched_share.sby`` does not finish, and that job is kept out of
  ``make formal``. The wrapper has no per-cycle bound on a
  thread's lag behind its paced share from which induction could reach the
  end of the window. The urgent group property takes the group from the
  scheduler's own register, so it does not show that a thread behind its
  floor pace is put in the group, nor that a thread issuable throughout a
  window reaches its floor. A property that such a thread is put in the
  group was not decided at two threads within 900 s and is not in the
  wrapper (``dv/formal/README.rst``, section Scheduler job).

* ``ctrl``: the semaphore model follows the flags, not the program, so it
  does not show that critical sections exclude each other. Debug access,
  the register map and run control are not proven.
* ``dec_sb``: one thread's scoreboard. The decode masks that feed it are
  left out, and killed writes are counted as landing, as the RTL counts
  them.
* ``dma``: bursts are one beat, and six of the eight channels stay idle. Two
  channels are the fewest at which two lists share the 16 read slots. The
  walker's addressing, the descriptor extent check, the inbound merge and
  the outbound data path are cut points (free values), so the proofs say
  nothing about addresses, data or the configuration error. Every region is
  open, so no protection stop is proved. The properties are not inductive on
  their own, so the wrapper adds facts that hold in every reachable state,
  proved in layers by induction of depth 1 (walker, writes, slots, the read
  slot lists in four parts, limits, channels), each layer assuming only the
  layers before it.
* ``lsu``: the checks are bounded at 8 cycles (7 for the books and the
  queues), because the unbounded proofs on the replay queues ran out of
  1,800 s. The replay bound and the stamp order are not proved, and data is
  checked by the LSU testbench and the Murphi models. The LSU chapter gives
  the full list.

Planted faults in copies of the RTL (a scoreboard read one cycle early, a
destination check without the landing cycle, a barrier arrival kept after
its thread leaves, a DMA channel idle with writes outstanding, a read slot
linked behind a stale tail, a scheduler pair allowed three operations and a
FIFO pointer that wraps early) made the matching proofs and simulation tests
fail. None is kept.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/table.rst`` (30 one-line
faults, deliberate test bugs, half in control logic) to a copy of the tree
and runs the row's test, which must fail. ``dv/mutants/README.rst`` gives
the draw, the operators and the rules for rows whose lines change.

Not checked
-----------

These behaviors are checked by no test:

* the program memory write rate of 25 cycles for 16 beats, which
  ``host_rate`` prints but does not compare,
* INCR host reads of the lengths from 41 to 256 beats that
  ``corner_host_reads`` skips,
* a change of a thread's regions reaching a buffered loop body only when
  playback ends, and a host write into a buffered body,
* the number of bundles played from the loop buffer for body lengths 6, 9 to
  11, 13 to 15, 17 to 22 and 24 to 30, which the top-level case compares by
  results only,
* kills of several threads in one cycle, interrupts, WAIT, single steps and
  fetch faults in the credit cases,
* the DMA protection check with unaligned system and local offsets, and the
  first error of two B responses (they return in any order),
* the fault address, which the register map does not hold,
* the system cases in the small build other than ``sys_vrd_shift``,
  ``sys_issue_share`` and ``sys_reset_pm_write``, and the four kernels, ``kern_all4``
  and ``kern_smt`` in the small build, whose data layouts assume 64-byte
  vectors.
* a soft reset in the first two cycles of a host halt's drain at the top
  level, because two APB writes are at least three cycles apart. The
  control unit testbench reaches those cycles in the large build only.
