Verification
============

The top-level testbench (``tb_top``) drives ``gj_dsp`` through its own ports
only. It loads programs and data through the host port, starts threads
through APB, waits for every thread to halt and reads the data memory back.
Every thread is also run alone on the reference model, a sequential
transaction-level model of the instruction set, and the two results must
agree however the threads interleave.

Environment
-----------

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 18 30 52

   * - Component
     - File
     - Contents
   * - AXI4 memory
     - ``dv/bfm/gj_axi_mem_bfm.sv``
     - DMA subordinate at either width, random ready on AW, W and AR, random valid gaps on R and B, 20 to 200 cycles per burst, SLVERR or DECERR on a chosen address range, R and B responses of different IDs out of order with a latency of their own, same-ID order kept
   * - AXI4 host
     - ``dv/bfm/gj_axi_host_bfm.sv``
     - 64-bit manager with INCR, WRAP and FIXED bursts, narrow strobes and random BREADY and RREADY
   * - APB4 manager
     - ``dv/bfm/gj_apb_bfm.sv``
     - read and write tasks that return PSLVERR
   * - Interrupt sources
     - ``dv/bfm/gj_irq_bfm.sv``
     - pulses on ``irq_i`` by task or at random
   * - Assembler
     - ``dv/tb/gj_asm_pkg.sv``
     - one encoding function per operation class, bundle builder, packing into 256-bit fetch packets
   * - Reference model
     - ``dv/model/gj_ref_pkg.sv``
     - one thread per object, commit trace and memory image
   * - Vector generator
     - ``dv/model/ref_vectors.py``
     - py3gpp Gold sequences and NumPy fixed-point kernel results, written under ``build/`` when a test starts
   * - Program generator
     - ``dv/gen/gj_gen_pkg.sv``
     - random latency-honoring schedules from fixed seeds
   * - Test cases
     - ``dv/tb/gj_tests_pkg.sv``
     - directed programs and random mixes, selected by ``+test=``
   * - Trace monitor
     - ``dv/tb/gj_trace_mon.sv``
     - commit-trace collection and comparison per thread

Every bus model checks its handshakes with concurrent assertions: payloads
hold while valid waits for ready, the APB access phase follows a single
setup cycle, and no handshake signal is unknown outside reset. The memory
model also flags INCR bursts that cross 4 KiB, illegal WRAP lengths, beats
wider than the bus and strobes outside the beat.

Running a test
--------------

Each line of ``dv/tests/top.list`` names a test, its file list, its top
module, a seed and plusargs. You run one top-level case with::

   tools/sim.sh NAME dv/tb/tb_top.f tb_top SEED build/dv/NAME +test=CASE +seed=N

The plusargs are ``+test=`` (a case name from the table below), ``+seed=``
(the generator seed) and ``+max_cycles=`` (the cycle watchdog, 2,000,000 by
default). The small build is selected at compile time with ``GJ_SMALL``.

A case package plugs in with one line in ``dv/tb/tb_top.f`` and one line in
the prefix case of ``run_package_case`` in ``tb_top.sv``, which calls the
package's dispatch task with the services it needs. The dispatch task must
reach each case through a static method of a class of its package, because
Verilator copies package tasks into their callers and would otherwise compile
the whole package as one function (see ``dv/coverage/README.rst``).

Running every test
------------------

``make test`` runs every line of ``dv/tests/*.list`` in the simulator and
prints a verdict per line, then the totals and the time the run took. The
lines of the top-level testbench start first because they run longest.
``GJ_TEST_JOBS`` lines run at a time (one per core by default), and each
line gets one simulation thread and one build thread (``GJ_SIM_THREADS`` and
``GJ_SIM_BUILD_THREADS``, described in ``tools/README.rst``). You can set
any of the three on the command line. ``make mutants`` takes the same
defaults. A single ``tools/sim.sh`` call without them uses the simulator's
own thread counts, which finish one test sooner at a higher CPU cost.

Fourteen lines chosen evenly by their run time (six of the top-level
testbench and eight unit lines) were run with each setting below, confined
to two cores (``taskset -c 0,1``) while other work kept the 8-core machine
at a load average of 29 to 35.

.. table:: Fourteen lines on two cores

   ================================================ ========= ==========
   Setting                                          Wall      CPU time
   ================================================ ========= ==========
   2 lines at a time, one thread of each kind       255 s     217 s
   2 lines at a time, the simulator's own counts    258 s     203 s
   1 line at a time, the simulator's own counts     266 s     227 s
   ================================================ ========= ==========

The three settings are equal within the noise of the shared machine. A
sample of 40 lines (20 of the top-level testbench and 20 unit lines, chosen
the same way) was then run on all eight cores, where the load average from
other work was 17 to 34 before the runs.

.. table:: Forty lines on eight cores

   ================================================ ========= ==========
   Setting                                          Wall      CPU time
   ================================================ ========= ==========
   8 lines at a time, one thread of each kind       437 s     591 s
   7 lines at a time, the simulator's own counts    558 s     1,288 s
   ================================================ ========= ==========

With its own counts every test takes twice the CPU time on eight cores, so
one thread of each kind is the setting for every core count.

Continuous integration
----------------------

``.ci/run`` installs the packages it needs, runs ``make -j3 lint`` and then
the other targets, and prints the time and exit status of each. On a
machine with four cores or more, ``make formal`` and then ``make mutants``
run beside ``make test``, ``make elab`` and ``make coverage``, with a
quarter of the cores as their job count, and their output lines start with
``[side]``. They fill the cores that the longest proofs, the last long tests
and the coverage builds of the top-level testbench leave idle. With fewer
cores every target runs in turn, because no core is left idle to fill. Each
target keeps its own exit status, and the run fails when any target fails.
The formal tasks start with the scheduler's and then the load-store unit's,
which take longest.

Reference model
---------------

The model runs one bundle at a time. All operations of a bundle read their
sources first, memory accesses then take effect in encoded slot order (M0
before M1), and register writes follow. A bundle that breaks a bundle rule,
runs past program memory, lies outside every execute region, or holds a
misaligned or unpermitted access writes nothing and stops the thread with
the fault code of the ISA chapter. The model checks the execute permission
of the PC first, then the end of program memory and then the execute
permission of every other byte of the bundle. When a bundle ends on the last
word of program memory and the thread goes on in sequence, the next bundle
faults with the fetch cause at PC 0, as in the front end's fault list. For
each thread the model records:

* the PC of every committed bundle, in order,
* for every scalar, predicate, address, modifier and vector register, the
  ordered list of values written (P0 writes are dropped),
* the final data memory image and which bytes the thread wrote.

The model does not predict the cycle counter, the DMA control registers or
interrupt timing. A program that reads the first two is reported, and the
interrupt tests compare only the state that the handler does not touch.

Checks
------

A case passes when, for every thread it starts:

* the trace monitor saw exactly the model's bundle PCs and, per register,
  exactly the model's values in the model's order,
* the halt cause read over APB matches the model (halt or fault code),
* every data memory byte that a case loaded or that any thread's model
  wrote reads back as expected through the host port.

Registers are compared per thread and per register in program order, so the
result does not depend on how the scheduler merged the threads. Threads use
disjoint data regions unless a case synchronizes them. Accumulators and the
Gold state are not traced, so programs read them out into vector registers
and store them before they halt.

Every program starts by writing every register it later reads, because the
runner starts the DUT from random state.

Cases
-----

.. table:: Top-level cases

   ======================== ================================================================================
   Case                     What it runs
   ======================== ================================================================================
   scalar_ops               every S-slot operation, compares, predicate logic, guards both ways, MFCR
   control_ops              BR, BRL, JR, LOOP with counts 0 to 3, LOOPI, a two-level nest, loop count read
   memory_ops               every load and store size, sign and zero extension, circular, bit-reversed and
                            linear post-update, unaligned vector access, a vector access over the top of memory
   gold_ops                 GINIT, GGEN, GJMP, VSFLIP with generated bits, Gold state read back by MFCR
   dr1_slot_order           M0 load over two lines with M1 store to the second line, and the mirror order,
                            while another thread loads from M0's first line every cycle
   dr2_lost_load            a load that loses, with a consumer and a 1-cycle writer of its register at
                            distance 4, and a multiply consumer one bundle after the multiply
   dr3_compare_guard        a compare guarding the next bundle, run alone, with zero stall cycles expected
   dr7_replay_fill          one thread with two memory operations a bundle to conflicting lines while the
                            other threads run random programs
   dr8_mac_move_waw         VRD (latency 3) and VSPLAT (latency 1) writing one vector register at distances
                            1 to 4 bundles
   cc_replay_store_load     a store that replays, then a load of the same line by the same thread
   cc_wrap_top              unaligned vector load and store that wrap from the top of memory to address 0
   random_alone             one thread, one memory operation a bundle, no branches, zero stall cycles
                            expected
   random_t1, random_t2,    random latency-honoring programs on one, two and four threads
   random_t4
   random_long              four threads with 1,000 random bundles each, for the long list
   ======================== ================================================================================

A case with two or more threads uses the second thread as the source of bank
conflicts (``hammer``) where the case needs a lost access, so those cases
reach their corner only in a build with two or more threads.

Random programs
---------------

The generator tracks, per register, the number of the thread's own bundles
until it may be read or written again, and only picks free registers. MAC
operations that accumulate into a busy accumulator are the one exception
the ISA allows. A guarded forward branch takes the larger count of its two
paths at the target, and a counted loop is drained at both ends so that
every iteration starts from the same state. Scalar registers R22 to R27 hold
constants (Gold seed, jump length, data and dump bases) and are never
written by the body.

.. table:: Address registers of random programs

   ========== ===================================================================
   Register   Use
   ========== ===================================================================
   A0 to A3   fixed bases, offsets of up to 64 scaled immediates either way
   A4         circular buffer of 256 bytes, 12-byte steps
   A5         bit-reversed walk of 64, byte accesses only
   A6         linear walk of half a vector, rebased at least every seven uses
   A7         dump pointer
   ========== ===================================================================

The reverse carry of the bit-reversed mode runs from bit 17 down to bit 0,
so a bit-reversed walk of word or vector accesses would become misaligned.
The generator therefore uses it for byte accesses only.

Cover points
------------

The test plan's cover points are SystemVerilog cover properties and
covergroups in ``dv/cover/``. Each file holds one module that is bound into a
unit of the design, so a testbench that contains the unit carries its points
and a testbench without it binds nothing. The coverage run compiles
``dv/cover/cover.f`` beside every testbench in its Verilator build and then
runs::

   python3 dv/cover/check.py MERGED.dat [MORE.dat ...]

The checker takes the list of points from the sources named in ``cover.f``
(every ``cover property`` label and every covergroup). It reads Verilator's
coverage data files itself, because ``get_coverage()`` returns 0 in
Verilator. A property is identified by its module and label and a covergroup
bin by its group and bin, and counts are summed over instances, testbenches
and files. The checker prints each point that is not hit, or is missing from
the data because no testbench that binds it was built, and then exits 1. An
unreadable file or line stops it with an error. The covergroups use plain
crosses only, because Verilator ignores ``binsof``, and every bin of a cross
is reachable.

``cover.f`` lists ``rtl/gj_pkg.sv`` again for the testbenches that do not
compile the package. Verilator then reports the package as a duplicate
(MODDUP) in the others and keeps one copy. The simulator accepts the same
list after a testbench's own list, although it reports no counts.

.. table:: Bind modules

   ====================== ==================== ================================================
   Module                 Bound into           Signals used
   ====================== ==================== ================================================
   ``gj_cover_sched``     ``gj_sched``         ``rd_op_o`` and ``perf_o``
   ``gj_cover_lsu``       ``gj_lsu``           its ports (requests, loss, landing and lane
                                               reports, ``replay_empty_o``, DMA and host
                                               bank ports)
   ``gj_cover_thread``    ``gj_ctrl_thread``   its ports (commands, state, halt reason,
                                               fault cause, EPC, loops, breakpoints)
   ``gj_cover_ctrl``      ``gj_ctrl``          the APB4 port and the debug write port
   ``gj_cover_fetch``     ``gj_fetch_thread``  ``redirect_i`` and the front end's loop state
                                               (``loops_q``, ``playing_q``, ``take``,
                                               ``loop_again``, ``loop_back``, ``begin_play``,
                                               ``fill_index``), which has no port
   ``gj_cover_dma``       ``gj_dma``           the AXI4 manager port and ``reg_req_i``
   ``gj_cover_dma_chan``  ``gj_dma_chan``      its register write ports, ``regs_o``,
                                               ``busy_o`` and ``outbound_o``
   ``gj_cover_host``      ``gj_host``          the AXI4 subordinate port
   ``gj_cover_top``       ``gj_dsp``           ``rd_op``, ``ctl``, ``redirect``, ``mfault``,
                                               ``mloss``, ``replay_empty`` and the
                                               synchronized reset
   ====================== ==================== ================================================

The load-store points use only the LSU's ports. Two of them can therefore
only infer what happened inside it. ``buffer_forward_load`` is a new load
that a store of its thread from the last four cycles covers, reported without
a loss while the thread holds replay entries. ``cc_replay_store_then_load`` is
a load of the line of such a store while the thread holds entries. Neither
point can tell which access holds the entry.

.. table:: Cover points

   ================================================ ============================================== =========================
   Requirement item                                 Points (module)                                Case that hits it
   ================================================ ============================================== =========================
   MAC and scalar-to-vector move on one register    ``dr8_move_one_after_readout``, ``_two_``,     top_dr8_mac_move_waw
                                                    ``_three_`` (sched)
   replayed store, then a same-line load            ``cc_replay_store_then_load`` (lsu)            lsu_random, lsu_pairs [m]
   fault with older MACs in flight and replays      ``cc_fault_with_macs_and_replays`` (top)       sys_fault_mac
   interrupt at the end of a buffered loop          ``irq_at_loop_end`` (thread),                  sys_irq_loop_end
                                                    ``redirect_while_playing`` (fetch)
   unaligned load wrapping at the top of memory     ``wrap_load``, ``wrap_store`` (lsu)            lsu_directed [m], top_cc_wrap_top
   DR-1 slot order                                  ``bundle_store_then_load``,                    lsu_directed, lsu_pairs [m]
                                                    ``bundle_load_then_store``,
                                                    ``bundle_store_then_store``,
                                                    ``bundle_older_load_lost`` (lsu)
   DR-2 lost load and its consumer                  ``dr2_consumer_of_lost_load`` (top)            top_dr2_lost_load
   DR-3 guard from the compare before               ``dr3_guard_after_compare`` (sched)            top_dr3_compare_guard
   DR-4 interrupt in a loop                         ``irq_in_loop`` (thread)                       sys_irq_loop_end
   DR-5 return lanes                                ``four_lanes``, ``unaligned_load_lost`` (lsu)  lsu_loads, lsu_pairs [m]
   DR-6 partial stores                              ``byte_store``, ``half_store`` (lsu)           lsu_random, lsu_pairs [m]
   DR-7 and SR-4 credits                            ``credit_stall`` (sched), ``bundle_one_lost``  top_dr7_replay_fill, lsu_pairs [m]
                                                    (lsu)
   DR-8 write-after-write                           as the first corner case                       see above
   DR-9 full loop buffer                            ``dr9_full_body_buffered`` (fetch)             cov_loop_nest
   SR-1 two loads to one register                   ``sr1_lost_load_then_load`` (lsu)              cov_load_pair
   SR-2 taken branch in a loop body                 ``sr2_branch_in_loop`` (top)                   top_sr2_branch_in_loop
   SR-3 Gold state per thread                       ``sr3_gold_two_threads`` (sched)               random_t4
   SR-5 withdrawn waits                             ``cg_sleep_exits`` (thread)                    see below
   SR-6 long bursts                                 ``sr6_long_read_burst``,                       kern_dma
                                                    ``sr6_long_write_burst`` (dma)
   every fault cause                                ``cg_thread_halts.fault_cp`` (thread)          sys_faults, sys_fault_mac
   every operation of every slot                    ``gj_cover_op.issued`` (sched), one per        top_scalar_ops, top_control_ops, top_memory_ops, top_gold_ops, top_random_*
                                                    operation and encoded slot
   twin steering of each pair, both ways            ``gj_cover_slot.steered`` (sched), one per     top_random_t2, top_random_t4
                                                    paired slot
   replay sources and bank priority                 ``replay_load_lands``,                         lsu_random, lsu_loads, lsu_pairs [m]
                                                    ``replay_and_new_load_land``,
                                                    ``dma_write_loses_to_new_access``,
                                                    ``dma_read_loses``,
                                                    ``host_loses_to_new_access``,
                                                    ``dma_write_wins_fourth_cycle``,
                                                    ``dma_read_wins_fourth_cycle``,
                                                    ``dma_wins_over_new_access``,
                                                    ``dma_wins_over_replays``,
                                                    ``dma_streams_bound_together``,
                                                    ``host_wins_sixteenth_cycle`` (lsu)
   forwarding within a bundle and from the buffer   ``bundle_forward``, ``buffer_forward_load``    lsu_directed, lsu_pairs [m]
                                                    (lsu)
   unaligned accesses                               ``unaligned_load``, ``unaligned_store`` (lsu)  lsu_random, lsu_pairs [m]
   loop nesting 1 to 3, buffered and not            ``cg_loop_backs`` (fetch), depth by body       cov_loop_nest
   interrupts at loop ends and while asleep         ``irq_at_loop_end``, ``irq_asleep`` (thread)   sys_irq_loop_end, cov_sem_sleep
   single-step                                      ``step_from_halt``, ``step_in_loop``,          dbg_step, sys_run_control
                                                    ``cg_thread_halts.reason_cp`` (thread)
   each breakpoint                                  ``breakpoint_0`` to ``breakpoint_3`` (thread)  cov_breakpoints
   semaphore and barrier waits with withdrawal      ``cg_sleep_exits`` (kind by exit: wake,        sys_sem_barrier, sys_barrier_sleep, sys_wait_irq, cov_sem_sleep
                                                    interrupt, halt, soft reset), ``wait_woken``,
                                                    ``wait_interrupted``, ``give_withdrawn``
                                                    (thread)
   each DMA error and abort                         ``read_slave_error``, ``read_decode_error``,   cov_dma_ends, sys_dma_error_event
                                                    ``write_slave_error``,
                                                    ``write_decode_error`` (dma),
                                                    ``abort_by_register``, ``abort_by_mtcr``,
                                                    ``error_inbound``, ``error_outbound``,
                                                    ``descriptor_refused``, ``aborted_inbound``,
                                                    ``aborted_outbound`` (dma_chan)
   each reset in mid-traffic, then a first access   ``reset_with_new_access``,                     lsu_reset [m], sys_reset_traffic, cov_stop_replays, dma_reset, host_reset
                                                    ``reset_with_replays``,
                                                    ``reset_with_dma_or_host``,
                                                    ``access_after_reset`` (lsu),
                                                    ``reset_with_reads``, ``reset_with_writes``,
                                                    ``register_access_after_reset`` (dma),
                                                    ``reset_in_write_burst``,
                                                    ``reset_in_read_burst``,
                                                    ``write_at_first_ready``,
                                                    ``read_at_first_ready`` (host),
                                                    ``reset_in_access``, ``access_after_reset``
                                                    (ctrl), ``soft_reset_running``,
                                                    ``soft_reset_with_replays``,
                                                    ``halt_with_replays`` (thread)
   debug access                                     ``debug_write_scalar``,                        dbg_regs
                                                    ``debug_write_predicate``,
                                                    ``debug_write_address``,
                                                    ``debug_write_modifier``,
                                                    ``debug_read_started``,
                                                    ``debug_start_refused`` (ctrl)
   ================================================ ============================================== =========================

DR-10 is a timing finding and has no cover point. Its runs are the unit
synthesis runs named in the design review.

A case marked [m] was run in a Verilator build with the points compiled in,
and its coverage data file shows the point hit. Every other case in the last
column is the case written or chosen to reach the point, and its hit has not
been measured yet (see the results below).

The block has one reset input, and every unit is reset by its synchronized
copy. At the top level a reset of one unit alone is therefore a reset of the
block (``sys_reset_traffic``), and the unit testbenches reset their unit
alone. A soft reset of one thread is the per-thread reset.

Cases for cover points
~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/cover.list`` were written for points that no other
case hit. They live in ``dv/tb/gj_cover_tests_pkg.sv``, run on ``tb_top`` with
``+test=NAME`` like the system cases, and compare every thread they start
with the reference model run alone.

.. table:: Cover cases

   ==================== ======================================================================
   Case                 What it checks
   ==================== ======================================================================
   cov_breakpoints      all four breakpoints of one thread on four bundles, two loop passes,
                        STATUS, FAULT_PC and PC at each of the seven stops, resume past each
   cov_sem_sleep        a thread asleep on SEMTAKE that the host holds is soft reset, then
                        halted and resumed, then interrupted (EPC is the SEMTAKE), and runs
                        on when the host frees the semaphore
   cov_loop_nest        loop nests of depth 1, 2 and 3 with 3-bundle and 40-bundle bodies,
                        and a 32-bundle body, with the registers and stores compared
   cov_dma_ends         decode errors on an inbound read and an outbound write, a slave
                        error on an outbound write, a refused descriptor, aborts through
                        APB in both directions and an abort by a thread's MTCR, each with
                        its STATUS, and the inbound data around the failed beat
   cov_stop_replays     host halt and soft reset of a thread whose loads replay on one bank
                        against another thread, three times, then full runs against the
                        model
   ==================== ======================================================================

The memory model's error responses are SLVERR unless a case sets
``error_resp`` (``cov_dma_ends`` sets DECERR through a hook in ``tb_top``).

Cover point results
~~~~~~~~~~~~~~~~~~~

The points were compiled with every testbench of ``dv/tests/*.list``, both in
Verilator (``--lint-only``) and in the simulator. Only the AGU testbench does
not build in Verilator, with or without the points, because of an internal
error of the tool in the testbench itself.

Counts were measured only for the seven LSU tests of ``dv/tests/lsu.list``, in
a Verilator build of ``tb_lsu`` with ``--coverage-user`` and the points,
checked with ``dv/cover/check.py``. They hit 31 of the 32 LSU points. The one
left is ``sr1_lost_load_then_load``, which ``cov_load_pair`` was written for
at the top level. A Verilator build of ``tb_top`` with the points compiles
once a wide constant is no longer passed to the system environment's
constructor, but every case then stops at its first step with a null handle
in the testbench, so the top-level counts, and with them the full figure of
``make coverage``, have not been measured here. Every cover case passes in
the simulator.

Status
------

Every case in the table above runs on the design and is registered in
``dv/tests/top.list``, together with a taken branch inside a loop body
(``top_sr2_branch_in_loop``), a second seed of ``random_t4`` and three cases
of the small build. The DMA with error injection, the interrupt on the last
bundle of a buffered loop, the protection fault with MACs in flight and the
reset of the whole block in mid-traffic are system cases (see below). A
checker that the generated programs honor the latencies on every executed
path exists only for the kernels (``kernels_on_model``), not for the random
generator.

Model and bus-model checks
--------------------------

These run without the design:

.. table:: Checks without the design

   ====================== =========================================================================
   Test                   What it checks
   ====================== =========================================================================
   bfm_selftest           host manager into the memory model at 64 bits: 300 random INCR, WRAP,
                          FIXED and narrow bursts against a byte shadow, SLVERR injection, APB
                          transfers with wait states and PSLVERR, an interrupt pulse, and a reset in
                          mid-burst followed by an access
   model_vs_numpy_*       the model against py3gpp for eight Gold seeds with jumps of up to 4,000,
                          and against NumPy for real and complex MACs, VRD rounding and saturation,
                          VADDS, VSHUF, VSFLIP, VRMAX and VRARGMAX, in both builds
   cases_on_model_*       every directed and random case halts on the model without a fault and fits
                          its 16 KiB code window
   ====================== =========================================================================

System cases
------------

The system cases drive the block only through its ports and check what a user
of the block can see: register values, thread status, memory contents and the
commit trace of every thread. They run in the large build on ``tb_top`` with
``+test=NAME`` and are listed in ``dv/tests/system.list``. The cases live in
``dv/tb/gj_sys_tests_pkg.sv``. They reach the bus models through a small class
in ``tb_top``, so a case is a task of the package and needs no change to the
testbench.

Each thread's results are compared with the reference model running that
thread alone. Interrupt handlers in these cases own R24, R27, R28, R29 and A5,
keep a counter in memory and log every EPC. Their bundles and registers are
left out of the comparison, and you check their effect through the counter
and the log. A handler entry must start at ``VECTOR_BASE + 32 * n``, its CAUSE
must be the line, and the first bundle after RTI must be at the EPC it read.

.. table:: System cases

   ===================== ==================================================================
   Case                  What it checks
   ===================== ==================================================================
   sys_host_bursts       program and data memory through INCR, WRAP and FIXED bursts, narrow
                         sizes, random strobes and strobes outside the beat, against a byte
                         shadow, with 120 random bursts, two writes merged into one packet,
                         and DECERR with zero read data on four unmapped addresses
   sys_apb_regs          reset value of every register of the map, write and read-back of each
                         writable field, ignored writes to read-only and W1C registers,
                         semaphore read-to-take, the DMA window, PSLVERR on undefined
                         addresses, missing thread blocks and partial strobes
   sys_run_control       host halt, six single steps, resume and soft reset in mid-run while
                         the other threads run on, each thread against the model
   sys_breakpoint        four stops on one breakpoint with FAULT_PC, PC, SYS_CAUSE and
                         ``event_o``, a resume past each, then a run to the end
   sys_irq_basic         a disabled line, a 60-cycle pulse taken once, IRQ_PENDING, STATUS bit
                         3 after RTI and a second interrupt
   sys_irq_loop_end      loops of 1 to 3 bundles with counts 0 to 3, interrupted at 24 delays
                         after a marker bundle, so that every bundle position is reached
   sys_irq_multi         one edge on a line that all threads but the last have enabled
   sys_fault_mac         a data permission fault in a bundle that follows VRD readouts still in
                         flight, while the other threads replay loads into one bank, at four
                         start offsets
   sys_faults            illegal bundle, misaligned load, fetch past program memory and a
                         branch out of the only execute region
   sys_sem_barrier       two threads incrementing a shared counter under one semaphore, and a
                         barrier of every thread with staggered arrivals in three phases
   sys_wait_irq          WAIT woken by a pending line with interrupts off, and with interrupts
                         on, where the handler moves EPC past the WAIT
   sys_barrier_sleep     a thread asleep at a barrier is interrupted, soft reset or halted,
                         and the barrier must then complete only when both threads arrive
   sys_dma_thread        a thread programs inbound and outbound transfers with MTCR, sleeps on
                         semaphores that the host frees on each DMA event, and processes the
                         block in between
   sys_dma_error_event   an AXI SLVERR beat with ERROR, the event, SYS_CAUSE cleared through
                         APB, and EVENT causes gated by EVENT_ENABLE
   sys_reset_traffic     block reset at three points of traffic on every port, handshakes low
                         during reset and in the first cycle after it, a host burst and an APB
                         read presented during reset, reset values, then a normal run
   ===================== ==================================================================

Rules the cases follow
~~~~~~~~~~~~~~~~~~~~~~

A sleeping thread takes an interrupt with the WAIT or BARRIER bundle as its
EPC, so RTI runs that bundle again. A handler that is meant to end a WAIT
must therefore move EPC past it with MTCR before RTI. The cases do so.

A thread cannot read DMA status with MFCR, so it waits for a transfer on a
semaphore that the host holds and frees when the channel event arrives.

The global registers have no reset column in the register map. The cases
expect every counter except CYCLE_LO to read 0 after reset and no thread to
have run.

Results
~~~~~~~

All fifteen cases were run on the design, one at a time, with the command that
``make test`` uses for each line of a list. Eleven pass. Four fail and are listed in ``dv/known_issues.txt``:

.. table:: Failing system cases

   ================== ==== ===============================================================
   Case               Seed What is seen
   ================== ==== ===============================================================
   sys_run_control    3    a single step from PC 0x003c, the second bundle of the loop
                           body, after steps across the loop-back, leaves thread 0
                           Running with no commit for 2,000 cycles (step 5 here, step 2
                           with seed 1)
   sys_irq_multi      7    MFCR EPC in threads 1 and 2 returns 0x007c, which is thread
                           0's EPC, while RTI returns them to 0x4074 and 0x807c as it
                           should
   sys_barrier_sleep  12   after thread 0 is soft reset asleep at BARRIER mask 3, thread
                           1 passes its BARRIER alone instead of sleeping
   sys_sem_barrier    10   the host port's ready-in-reset assertion fails at the first
                           clock edge, before any traffic, because the random start state
                           can leave the synchronized reset low with no falling edge
   ================== ==== ===============================================================

The case's own checks pass in the sys_sem_barrier run, and the whole case
passes with seed 11. Its failure affects any top-level case whose seed gives
that start state.

Limitations
~~~~~~~~~~~

The cases run in the large build only. The reset case does not check that a
DMA burst or a host burst was in flight at the moment of reset. It only
starts them a fixed number of cycles before. The fault case counts replays
over the whole run but cannot show that a load of another thread sat in the
replay buffer in the fault's own cycle. Register access to a halted thread is
tested by the cases of ``dv/tests/debug.list`` and ``dv/tests/debug_all.list``
below.

Load-store windows and register access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/lsu_top.list`` (``dv/tb/gj_lsu_tests_pkg.sv``) run on
both builds and compare every thread's commit trace, halt cause and every
loaded or stored byte with the model. A monitor (``dv/tb/gj_lsu_mon.sv``)
records commit cycles and the LSU's bank writes, and each case fails when a
window that it needs was never reached.

.. table:: Load-store window cases

   ================ ==========================================================================
   Case             What it runs
   ================ ==========================================================================
   store_load       a load one and two bundles after a store that another thread delays
   dma_store_load   the same, with the store delayed by the DMA
   forward_grant    a load forwarded from a buffered store in the cycle that store is written
   fault_kill       an older access still replaying when a younger bundle takes a protection
                    fault, in eight rounds built so that the older store is granted in the
                    fault's EX2 cycle (each round with a store must reach it) and eight
                    rounds of random traffic
   split            an unaligned access whose two lines are written in different cycles, with
                    a younger overlapping store of the same thread waiting, first in a case
                    built so that the access's first line waits behind stores of its own
                    thread (every pair must reach its window), then beside hammer traffic
   wrap_top         unaligned accesses over the top of memory with both banks contended
   slot_overlap     M0 and M1 of one bundle overlapping, in both slot and word orders
   wrap_regions     protection of wrapped, aliased and holed accesses
   random           same-thread store and load pairs on a few lines, every thread on the same
                    banks, two DMA streams, on six seeds
   overload         three threads and both DMA streams on one bank
   host_starve      every thread keeps one bank busy while the host writes and reads back a
                    line of that bank six times, and each burst may take at most 15 cycles
                    a beat longer than the same burst on the idle bank (the host's
                    starvation bound)
   ================ ==========================================================================

In ``host_starve`` every beat of every burst loses all 15 cycles, because the
threads never leave the bank idle, so the longest burst equals the limit
exactly. It took 130 cycles for an 8-beat write and 132 for the read in the
large build, and 66 and 68 cycles for 4 beats in the small build
(``make test``). A host port that lost one cycle more per beat than the
bound allows fails the case.

The cases in ``dv/tests/debug_all.list`` (``dv/tb/gj_regs_tests_pkg.sv``)
halt one thread at a breakpoint inside a buffered loop while the others run,
read every register word of every class and the PC, compare them with the
model stepped to the same bundle, write every class (the loop count and the
Gold state included), resume, and compare every thread's trace and memory
with the model started from the written state. They also check that an
access to a running thread returns ``PSLVERR``.

Load return, credit, protection and DMA cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/verif_fwd.list`` (``dv/tb/gj_fwd_tests_pkg.sv``) run on
both builds and aim at the paths between the LSU and its neighbors: load data
returned on the lanes into the units that read it, the landing and loss
reports to the scoreboard, the credit return to the scheduler, the AGU's
protection check and the DMA's completion and beat count. Every thread is
compared with the model as in the load-store window cases. A monitor
(``dv/tb/gj_fwd_mon.sv``) counts lane writes, replay landings and lost loads
per thread and lane.

.. table:: Load return, credit, protection and DMA cases

   ======================== ================================================================
   Case                     What it runs
   ======================== ================================================================
   fwd_load_use             thread 0 loads into a scalar or vector register and reads it in
                            the next bundle to seven bundles later with every reader kind:
                            scalar ALU on either source, multiply, compare, VSPLAT, VMULS,
                            AMOV, AADD and MMOV, a store of the loaded value, VADD and its
                            kin, VROT, VRMAX and VEXT, VMUL, VCMUL and VAMOV read out by VRD,
                            and a younger write of the loaded register. Two stores ahead on
                            the load's bank make 45% of the loads replay. The other threads
                            load from the same banks in nearly every slot. After a barrier,
                            thread 0 releases two waiting word loads in the cycle in which a
                            pair of new loads completes, sixteen times, so that every lane is
                            written in one cycle, and reads every one of those loads four
                            bundles later
   fwd_load_use_dma         the same with both DMA streams on the loads' bank
   fwd_credit               every thread keeps its replay buffer full of stores on one bank,
                            takes a semaphore shared with another thread and gives it while
                            its buffer holds entries, so that both bundles are withdrawn with
                            their stores, takes three interrupts (the last while it sleeps
                            on a semaphore that the host holds), and ends with a data
                            permission fault with stores in flight. Then every thread fills
                            its buffer again with single stores
   fwd_protection_loads,    every thread in turn takes one access at a region edge (first
   fwd_protection_stores    byte above the limit, last byte below the base, straddling
                            either edge, inside a region without the right, outside with a
                            false guard, across two adjacent regions) of each size, reached
                            by base and offset, by post-update or from a base above the
                            memory size, after permitted accesses at the first and last
                            positions inside the region and beside older stores on a shared
                            bank
   fwd_dma                  four channels (two inbound, two outbound) beside two passes of
                            the load-use program, one of them with a SLVERR or DECERR beat,
                            then that channel again without the error
   ======================== ================================================================

Each case also checks the following:

* fwd_load_use fails unless every lane carried a load, a cycle wrote all
  four lanes and thread 0 lost at least ten loads in EX2.
* fwd_credit checks FAULT_PC, PC, SYS_CAUSE, the handler entries, their EPC
  (the last one must be the sleeping bundle) and the handler counter. It fails
  unless every thread was killed at least twice and ran out of credits. From
  the commit trace and the bank writes it counts the credits a thread holds
  after each issue. A bundle issues three cycles before its commit, a store
  that completes in EX2 returns its credit in the cycle before its bank
  write, and a store that took an entry returns it in the cycle of its bank
  write, one cycle after the entry is freed. With loads and killed bundles
  the count is a lower bound, which must not exceed 16. In the second run
  every thread stores single lines on one bank, the count is exact, and every
  thread must reach exactly 16.
* The protection cases check the halt cause, FAULT_PC, PC and SYS_CAUSE of
  every thread, that the faulting bundle's other store was not written, and
  that every thread took at least one fault. The model decides each outcome,
  and a case that does not fault where its edge says it should is itself an
  error. The case shrinks every region bound to whole lines, because the
  region registers keep line bounds only, so an edge that would straddle an
  access inside one line leaves the access wholly outside the region.
* fwd_dma checks the STATUS of every channel (DONE, or ERROR alone for the
  failing one), that no burst is open when BUSY falls, the moved bytes, the
  bytes between rows, that no byte of the error beat is written, the channel
  event in SYS_CAUSE, and that thread 0 still ran when the last channel
  ended. DMA_BEATS must move by exactly the number of R and W beats that the
  memory model counted, over the four channels and again over the restart,
  and must read 0 after PERF_CTRL clears it.

Results
^^^^^^^

Every line of ``dv/tests/verif_fwd.list`` was run with the command that
``make test`` uses, on the RTL with this round's timing changes of the AGU,
the scalar unit, the DMA and the control unit, and all fourteen pass. They
pass again with the load-store unit's registered reports and late credit
return and the vector units' changes, where the second credit run still
reaches exactly 16 in both builds. The figures below come from the first of
these runs. Verilator lint of ``tb_top`` with these cases gives no error, but
the cases have not been built or run in Verilator.

.. table:: Results of ``dv/tests/verif_fwd.list``

   ===================================== ======================================================
   Line                                  Figures
   ===================================== ======================================================
   ``verif_fwd_load_use_s81``, ``_s82``  3,288 cycles, 175 and 159 loads of thread 0 lost in
                                         EX2, 16 and 17 cycles with all four lanes written
   ``verif_fwd_load_use_dma_s83``        3,366 cycles, 241 loads lost, 33 cycles with all lanes
   ``verif_fwd_credit_s84``              33 to 36 kills and 1,729 to 2,005 credit stall cycles
                                         per thread, at least 15 credits held, then exactly 16
                                         in the second run of every thread
   ``verif_fwd_protection_*_s85``        19 edge cases each, 3 to 5 faults per thread
   ``verif_fwd_dma_s86``, ``_s87``       DMA_BEATS equal to the memory model's count (682 and
                                         621 beats, 168 and 189 on the restart)
   ``verif_small_fwd_load_use_s91``      1,787 cycles, 173 loads lost, 17 cycles with all lanes
   ``verif_small_fwd_load_use_dma_s92``  1,852 cycles, 239 loads lost, 23 cycles with all lanes
   ``verif_small_fwd_credit_s93``        53 and 58 kills, 85 and 99 credit stall cycles, 16
                                         credits held in both runs
   ``verif_small_fwd_protection_*_s94``  19 edge cases each, 8 faults per thread
   ``verif_small_fwd_dma_s95``           609 beats, 189 on the restart
   ===================================== ======================================================

Limitations
^^^^^^^^^^^

The register map has no fault address register, so only the cause, FAULT_PC
and PC of a protection fault are checked. The lane that a load takes is not
chosen by the case. Loads of every reader kind land on lanes 0 to 2, and lane
3 carries only the crowded loads, each read four bundles later. Replayed loads
of thread 0 landed on lanes 0 and 1 only, because replayed loads claim lanes
first and three replays landed in one cycle only in fwd_load_use_dma. An interrupt drains
its thread rather than killing bundles, so the kills in fwd_credit come from
withdrawn SEMTAKE and SEMGIVE bundles and from the fault. These cases read
and clear DMA_BEATS only while the DMA is idle. A clear in mid-traffic is
checked by ``prot_dma_beats`` (next section).

Line protection, DMA checks and replay streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/prot.list`` (``dv/tb/gj_prot_tests_pkg.sv``) check the
line-granular protection regions, the DMA's protection check of channels
started by a thread, and the DMA's error registers. The cases in
``dv/tests/stream.list`` (``dv/tb/gj_stream_tests_pkg.sv``) check the replay
credits and the replay targets beside DMA streams. Every case runs in both
builds, and every thread that runs a program is compared with the model. The
testbench services of these cases and their cycle monitor are in
``dv/tb/gj_prot_stream_hooks.svh``, which ``tb_top`` includes.

.. table:: Protection, DMA and stream cases

   ==================== ================================================================ ======================
   Case                 What it checks                                                   Rule or requirement
   ==================== ================================================================ ======================
   prot_regions         Thread 0 holds [0x0000, 0x0fff] and [0x1040, 0x1fff] (0x1020 in  Protection regions
                        the small build) and thread 1 holds the line between them.       (control chapter),
                        A vector store at 0x0ff8 faults with nothing written, after two  load-store section
                        older stores and a load commit, and thread 1 commits for at      of the ISA
                        least 20 more cycles. A vector load and store across two
                        adjacent regions pass, also with the bounds written off the
                        line. A load at the top of memory minus 6 passes under region
                        0's reset value and under regions on the top and the bottom
                        line, and faults with the top line alone
   prot_exec_straddle   Thread 0 has execute on three lines below an edge and a bundle   Execute permission
                        of 2 to 8 words (a store first) starts 1 to 7 words before it.   (fault table of the
                        With no execute after the edge the bundle faults with cause 3,   ISA chapter, faults
                        FAULT_PC and PC at the bundle and nothing written. With a        of the fetch chapter)
                        region of its own on the next line it runs on to a HALT on that
                        line's last word. The same below the top line of program
                        memory, and with execute everywhere a bundle that ends on the
                        last word is followed by the fetch fault at PC 0
   prot_readback        Unaligned base and limit values written to every region of       Protection regions
                        every thread read back with the line bits forced, and aligned    (control chapter)
                        values read back unchanged
   prot_dma_guard       Thread 1, with read and write on 0x20000 to 0x2ffff (small       Protection (DMA
                        0x10000 to 0x17fff) only, starts channel 5 by MTCR: inbound      chapter)
                        and outbound at local address 0 (causes 6 and 5, no byte moved),
                        from two lines below its region's end (the first line past it
                        fails, the lines before it move) and wholly inside (DONE). The
                        same descriptors started over APB complete. STATUS, ERR_CAUSE,
                        ERR_ADDR, the channel event and every byte on both sides
   prot_dma_errors      SLVERR and DECERR on R and on B: the cause, the failing burst's  Error registers (DMA
                        address, the first error kept when two bursts fail on R, the     chapter)
                        earlier bursts moved, the error beat not written, the event,
                        writes to the error registers refused, and both registers
                        cleared by a restart
   prot_dma_beside      A DECERR on R, then on B, on one channel while another runs the  End of a transfer
                        other direction, which must still be busy at the error and then  (DMA chapter)
                        complete with cause 0 and every byte moved
   prot_dma_beats       PERF_CTRL clears DMA_BEATS in a cycle that has a beat, after a   DMA_BEATS and the
                        cycle that has one. After both channels end, DMA_BEATS must      counter clear
                        equal the R and W beats from the clear's cycle on                (control chapter)
   top_lsu_stream       Thread 0 issues two vector loads in every bundle for over 2,000  Credits (LSU
                        cycles while an inbound stream forces bank losses. Any credit    chapter), 8 entries
                        stall cycle while fewer than 8 of the thread's accesses wait     and 8 credits for IS
                        fails, and PERF_CREDIT must equal the scheduler's stall reports  to EX2 per thread
   kern_replay_full     Every thread runs the random vector program of ``kern_replay``   Replay targets of the
                        for over 20,000 cycles while one channel streams inbound and     requirements
                        another outbound. Any issue-stall cycle, a longest wait over 12
                        cycles or a 99th percentile over 3 cycles fails
   ==================== ================================================================ ======================

The small-build lines end in ``_small`` or start with ``prot_small_`` and
``top_small_``. The monitor counts a thread's waiting accesses from the LSU's
loss and landing reports. An access counts from its loss report until three
cycles after its landing report, because a landed entry is freed and returns
its credit in the two cycles after its lane claim, and the scheduler reports
a stall one cycle late. ``top_lsu_stream`` issues loads only, so that every
entry has both reports.

The wait bins (1 to 3, 4 to 12 and 13 or more cycles) give the 99th
percentile only as a bin. ``kern_replay_full`` therefore prints the bin from
the counters and also the exact 99th percentile of the replayed loads, whose
wait runs from the loss report to the landing report of the same thread and
destination register. It fails when either is over 3 cycles. Replayed stores
are counted by the bins only.

Results
^^^^^^^

The figures below are from one clean-clone run of ``.ci/run`` on the
committed RTL, where ``make test`` runs every line in the simulator and
``make coverage`` runs it again in Verilator. Every line but
``kern_replay_full`` and ``kern_replay_full_small`` passed in both.
``prot_exec_straddle`` and ``prot_small_exec_straddle`` came later and are
not part of that run. With the front end's check of a bundle's second line,
every round of both passes in the simulator and in Verilator.

.. table:: Results of ``dv/tests/prot.list`` and ``dv/tests/stream.list`` in the simulator

   ================ ========================================================================
   Case             Figures
   ================ ========================================================================
   prot_regions     the hole straddle faults with nothing written, large and small
   prot_readback    32 regions (small 16) written with unaligned bounds and read back
   prot_dma_guard   causes 6 and 5 with ERR_ADDR at the first failing line, then the
                    transfers inside the regions and the APB-started ones end DONE
   prot_dma_errors  causes 1 to 4 at the failing burst's address, kept on a second read,
                    cleared by a restart
   prot_dma_beside  cause 2 inbound and 4 outbound, the other channel ends with cause 0
   prot_dma_beats   DMA_BEATS 318 (small 324), equal to the beats from the clear's cycle
                    and 2 off from one cycle either side
   top_lsu_stream   1,495 losses (small 1,314) in 3,236 cycles, at most 2 loads waiting,
                    no credit stall
   kern_replay_full below
   ================ ========================================================================

.. table:: Replay targets beside two DMA streams (``kern_replay_full``), simulator

   ====== ====== ========= ======= ========== ==============
   Build  Stalls Within 3  Longest 99th pct.  DMA R / W
                           wait    of loads
   ====== ====== ========= ======= ========== ==============
   large  0      97.1%     7       4          51.9% / 47.9%
   small  0      95.9%     7       5          50.1% / 46.6%
   ====== ====== ========= ======= ========== ==============

"Within 3" is WAIT_SHORT over REPLAYS, so both builds put the 99th percentile
in the 4 to 12 bin and miss the target of 3 cycles. Stalls and the longest
wait meet theirs. The DMA columns are the shares of cycles with an R or a W
beat while the threads ran. The memory answers every beat at once after its
latency, so the streams ran as fast as the banks let them beside the threads.
``kern_replay_full`` and ``kern_replay_full_small`` are listed in
``dv/known_issues.txt``. Both were run again in the simulator after the
load-store unit was split into modules, with the seeds of their list lines,
and printed the same counts as the main line's RTL, line for line.

Limitations
^^^^^^^^^^^

``top_lsu_stream`` held at most two waiting loads and saw no credit stall, so
it checks the rule at low occupancy only and never drives a thread's buffer
full. The first error is checked to be kept on R only, because B responses of
different write slots return in any order and the first failing B response
is not known in advance. The protection check of the DMA is run with aligned
system and local offsets only, so a failing line reached by a beat that
straddles two lines is not covered.

Host reads, loop lengths and single steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/corner.list`` (``dv/tb/gj_corner_tests_pkg.sv``) run
in both builds and reach three behaviours that the other cases leave to
chance: host read bursts at the edges of the address windows, loop bodies of
every length around the loop buffer's size, and single steps of a thread
while the other threads run.

.. table:: Corner cases

   ==================== ================================================================ ======================
   Case                 What it checks                                                   Rule
   ==================== ================================================================ ======================
   corner_host_reads    The first and last 4 KiB page of both windows are written with   Transfers (host
                        full-width bursts. INCR reads of every size, of every length     chapter)
                        from 1 to 40 beats and of 44 longer lengths up to 256 (the
                        multiples of 23 and the lengths around 64, 128 and 256), either
                        end on the last byte of a page or start on its first byte, with
                        a random offset below the beat size. WRAP reads of every length
                        and size start on every beat of the first and the last wrap
                        block of each page. FIXED reads of every length and size read
                        the last beat of a page or an unaligned first beat. Every beat
                        must return the whole aligned 64-bit word written. INCR, WRAP
                        and FIXED reads of the unmapped pages beside each window must
                        return DECERR and zero data on every beat
   corner_loop_lengths  Every thread runs LOOPI bodies of 1 to 34 bundles of one to      Loop buffer (fetch
                        three operations, with counts of 2 to 6, and of 9 for the        chapter), LOOP and
                        lengths up to 5 and from 30. Each set-up follows a taken branch  LOOPI (ISA chapter)
                        and a varying number of one-word bundles, so bodies start on
                        every word of a packet. A third of the lengths per thread also
                        run as a loop set up by MTCR and entered in the middle of its
                        body by a branch. The threads run at once and are compared with
                        the model
   corner_step_busy     Every thread runs a counting loop, and each one in turn, the     Run control (control
                        last thread first, is halted while at least one other thread     chapter)
                        runs. It then takes five steps in a row, three rounds of resume,
                        host halt at once or within 12 cycles and a step, a step off an
                        enabled breakpoint at its PC, a resume that must stop on that
                        breakpoint at its next visit, and two steps from there. Each step
                        must commit exactly the model's next bundle within 2,000 cycles
                        and halt with reason Step, and every run is compared with the
                        model at the end
   ==================== ================================================================ ======================

The long INCR reads are thinned out, because a read of every length to 256 at
every size took six minutes in the simulator on a loaded machine. The reads
of the unmapped pages can check only the burst's worst response, because the
host bus model returns one response per burst, so each beat is checked by
its zero data.

Every line of ``dv/tests/corner.list`` passes in the simulator with the
command that ``make test`` uses. In Verilator the top-level testbench with
these cases passes ``--lint-only`` with the coverage run's language options,
but no Verilator build of it has been run, so their coverage counts and their
run time there are not known.

These behaviours of the three chapters are still checked by no test:

* the program memory write rate of 24 cycles for 16 beats, which
  ``host_rate`` prints but does not compare,
* INCR reads of the lengths from 41 to 256 beats that the corner case skips,
* a change of a thread's regions reaching a buffered loop body only when
  playback ends, and a host write into a buffered body, which the thread may
  ignore until its next redirect,
* the number of bundles played from the buffer for body lengths that the
  front end's unit testbench does not use (6, 9 to 11, 13 to 15, 17 to 22
  and 24 to 30), because the top-level case compares results only,
* a halt or soft reset written while a step runs, a step onto a bundle that
  faults or holds HALT, and a breakpoint reached while a thread drains after a
  host halt,
* a RUN_CTRL write with several command bits set, whose effect the control
  chapter does not give.

Credits around commit kills
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/verif_credit.list`` (``dv/tb/gj_credit_tests_pkg.sv``)
run in both builds and kill thread 0 in EX2, many times, in cycles in which
both of its memory slots carry accesses to the hot bank (bank 3) that cannot
be granted. The thread must then issue memory bundles at the rate its
credits allow and end with every credit back. A monitor
(``dv/tb/gj_credit_mon.sv``) records each kill of a thread with the two
memory requests of that cycle, and the scheduler's credit stall reports.

Every round runs thread 0 beside hammer threads that keep the hot bank
busy with stores and loads of their own lines. Some rounds add an inbound
and an outbound DMA stream of one line each on the hot bank, host line
writes and read-backs on the hot bank, or both. Thread 0's program has four
parts:

#. A kill loop of 10 to 21 passes. Two to five bundles of two vector stores
   on the hot bank leave replay entries, and a bundle with two hot-bank
   accesses (loads, stores or both, by round) is then killed.
#. A BARRIER alone, which waits until the replay buffer is empty.
#. A stretch of 120 to 168 loop passes of four bundles, each with two vector
   stores on banks 6 and 7, which no other requester uses.
#. HALT, or a faulting bundle with two more hot-bank stores ahead of it.

.. table:: Credit cases

   ================= ================================================================ ================
   Case              Kills                                                            Traffic
   ================= ================================================================ ================
   credit_kill_storm Each pass has two bundles with a BARRIER of thread 0 alone,      hammers, then
                     withdrawn while the buffer holds entries. Four of the five       with DMA, host,
                     rounds end with a fault: a word store into a read-only page,     both, and light
                     a bundle that loads two vectors into one register (illegal),     hammers with
                     a vector store at an odd address (misaligned) and the page       host
                     store again
   credit_kill_debug A breakpoint on the two-access bundle (6 to 10 hits, each        hammers with
                     resumed by the host), a SEMTAKE of a semaphore that the host     host, DMA, and
                     holds, withdrawn, and a SEMGIVE withdrawn while the buffer       both
                     holds entries, each with two hot-bank accesses. The host halts
                     the sleeping thread and resumes it, and frees the semaphore
                     every other sleep. One of three rounds ends with the page
                     store
   credit_kill_reset Thirteen rounds of the storm's kill loop, each cut short by a    hammers with
                     soft reset of thread 0 written d cycles after its 2nd to 7th     host, DMA, and
                     commit of the first BARRIER bundle, with d swept from 0 to 12.   both
                     A storm round ending in the page store follows, compared in
                     full
   ================= ================================================================ ================

Each case checks these, and fails on any miss:

* the commit trace, register writes, halt reason and fault PC of every
  thread against the model, and every loaded or stored data byte, except
  thread 0's trace and lines in a soft reset round,
* that thread 0 is halted with reason soft reset after each soft reset,
* the host's line reads against its writes,
* that the stretch commits all its bundles and that the scheduler reports no
  credit stall of thread 0 from the issue of its first bundle to the commit
  of its last. Its stores never lose a bank, so it holds at most 8 credits,
  and a stall means that at least 9 are lost,
* that in a final round of single stores, as in ``fwd_credit``, every thread
  holds exactly 16 credits at its peak, counted from its commits and bank
  writes,
* that the kills with both requests of thread 0 on the hot bank while its
  replay buffer number at least 8 a round in ``credit_kill_storm`` and 4 a
  round in ``credit_kill_debug`` and ``credit_kill_reset``. Its older
  store entries on that bank are picked first, so under the arbitration
  rules of the LSU chapter neither access can be granted. The monitor sees
  the requests and the buffer state, not the grants.

Note that a bundle made illegal by two loads into one register reaches the
load-store unit with no request, so that fault kills no access.

The testbench's cycle watchdog (2,000,000 cycles) stays armed, and the
design's assertions are left on. A lost credit was planted in a copy of
the testbench, which forced thread 0's credit return to zero in one cycle.
Both small-build cases then failed in the final round (15 credits at the
peak), but the top-level assertion that a thread with nothing in flight
holds all 16 credits reported nothing, although thread 0 sat halted with an
empty buffer for thousands of cycles. An extra credit planted the same way
was caught at once by the scheduler's own assertion. In these cases a lost
credit is therefore caught by the final round, not by that assertion.

Results
^^^^^^^

Each case ran with ``tools/sim.sh`` over seeds 1 to 8 in both builds, and
each list line through ``dv/run_tests.sh --one``.

.. table:: Credit case results

   ======================= ======================= ================================================
   Case                    Result                  Kills of thread 0 (all, with both slots, both
                                                   on the hot bank with entries held)
   ======================= ======================= ================================================
   credit_kill_storm       passes, seeds 1 to 8    174, 169, 169 (seed 111)
                           and 111
   credit_small_kill_storm passes, seeds 1 to 8    166 to 197, 163 to 193, 163 to 193 (seeds 1 to
                           and 113                 8)
   credit_kill_debug       passes, seeds 1 to 8    189, 186, 135 (seed 112)
                           and 112
   credit_small_kill_debug passes, seeds 1 to 8    195, 193, 126 (seed 114)
                           and 114
   credit_kill_reset       passes, seeds 115 and   139, 138, 138 (seed 115)
                           131 to 134
   credit_small_kill_reset passes, seeds 116 and   147, 146, 146 (seed 116)
                           141 to 144
   ======================= ======================= ================================================

Every run that passed held 16 credits at the peak of its final round on
every thread and had no credit stall in any stretch, and no run ended by
the watchdog. The reset case first failed, with 1 to 4 of 13 soft resets
lost in seeds 1 to 8 and 115, and 3 to 7 in the small build with seeds 1
to 8, 113, 114 and 116. A BARRIER withdrawn while the thread drained for
the reset put it to sleep, and the sleep dropped the reset. The control
unit now carries the reset through the sleep, and the seeds in the table
pass with it. Seeds 1 to 8, 113 and 114 of the reset case have not been run
since. In the storm case the data and misalignment faults met both slots on
the hot bank with entries held in every run.

These are still checked by no credit case: kills of several threads in one
cycle (only thread 0 is killed), a kill that meets the dropped pick of
another thread's killed access, interrupts, WAIT, single steps and fetch
faults.

Kernels and targets
-------------------

Four signal-processing kernels run as hand-scheduled programs, built with the
assembler's encoding functions in ``dv/tb/gj_kernels_pkg.sv``. Each one runs on
its own thread with its own code window (16 KiB from ``0x4000 * t``) and data
region (64 KiB from ``0x10000 * t``). Each one repeats a whole pass over its data
in a level-0 loop, so you can run it for any length without more data. The
schedules honor the declared latencies, software-pipelined across loop
iterations where the kernel allows it. The programs need the large build.

.. table:: Kernels

   ============== ====== ============================================================ ===================
   Kernel         Thread Work per loop pass                                           Bundles per pass
   ============== ====== ============================================================ ===================
   FIR            0      16 complex outputs of a 32-tap filter: VCMAC on both halves, 37
                         two accumulator pairs in turn, VRD and VOR readout
   equalizer      1      4x4 complex matrix times a vector on 16 subcarriers:          20
                         32 VCMUL and VCMAC, 8 VRD, 4 VOR, 20 loads, 4 stores
   gold           2      64 soft bits: GGEN, VROT, two VSFLIP, two loads, two stores    4
   butterfly      3      16 radix-4 butterflies: adds and subtracts, VSWAP and VCONJ    13
                         for the rotation by -j, three twiddle products by VCMUL
                         and VRD
   ============== ====== ============================================================ ===================

A complex product that fills a whole vector uses one accumulator per half (V0
on half 0, V1 on half 1), because two operations of one bundle must not write
the same accumulator. The half that an accumulator never receives stays zero
from the initial VACLR, so one VOR merges the two readouts. Loads that run past
the last block or group read padding that the case loads with the data, and
stores of the pipeline's first iterations land in a scratch area below the
output.

Checks
~~~~~~

``dv/model/kernels.py`` writes each kernel's input image and expected output
under the test's build folder when the case starts. It computes the output in
NumPy with the instruction set's arithmetic: 40-bit wrapping accumulation,
readout with a shift of 15, round half up and saturation, 16-bit wrapping
vector adds, and saturating negation in VCONJ and VSFLIP. The descrambling
sequence comes from py3gpp. The file's regions use the offsets in the
package's ``Fir*``, ``Eq*``, ``Gold*`` and ``Fft*`` constants, which both
files must keep equal.

A kernel case passes when the usual ``tb_top`` checks pass (the commit trace
and memory image of every thread against the reference model run alone) and
every output byte read back through the host port equals NumPy.

``kernels_on_model`` runs the same cases on the reference model without the
design. For every thread it also checks that the model executed at least the
bundles its loop counts require, and it replays the executed bundle sequence
through a latency checker. That checker fails when a bundle reads or writes a
register within the declared latency of an earlier write, allowing only
back-to-back MAC operations into one accumulator.

Target cases
~~~~~~~~~~~~

.. table:: Cases in ``dv/tests/kernels.list``

   ================== ==========================================================================
   Case               What it runs
   ================== ==========================================================================
   kernels_on_model   the four kernels and all four together on the reference model
   kern_fir, ...      one kernel alone on the design (``kern_fir``, ``kern_equalizer``,
                      ``kern_gold``, ``kern_butterfly``), about 2,500 cycles each
   kern_all4          the four kernels at once, same lengths
   kern_smt           each kernel alone, then all four at once, with operations per cycle
                      measured over windows
   kern_replay        random vector loads and stores on every thread with one DMA channel busy
   kern_replay_small  the same in the small build
   kern_dma           a 2D transfer that fills the data memory, then the same rows back out
   kern_dma_small     the same in the small build
   ================== ==========================================================================

``kern_smt`` runs each kernel alone for at least 3,000 cycles. It reads
CYCLE_LO and the thread's PERF_OPS 500 cycles after the start and again 2,000
cycles later. It then starts all four kernels with repeat counts that keep
every thread running for more than 21,000 cycles alone. It reads the counters
after 1,000 cycles and again 20,000 cycles later, and confirms that every
thread was still running. The case fails when the total operations per cycle
of the four is under 1.6 times the best kernel alone, and it prints both
figures. Each run also gets the full trace and NumPy checks.

``kern_replay`` gives every thread a 32-bundle loop of two vector accesses a
bundle. Each access is a load or a store with equal chance, at a random
unaligned or aligned address in the thread's own 16 KiB circular buffer, and
the program is fixed by the seed. Channel 0 meanwhile moves 128 overlapping
rows inbound into the upper half of the data memory, with the memory model
answering every beat at once after 20 to 200 cycles. The rows are sized from
the build. A row is 1/128 of the data memory (2,048 bytes in the large build
and 1,024 in the small one), which is 32 bus words in either build, and the
next row starts 63/128 of a row later. The system rows start 4 bytes past a
bus word, so the transfer takes 4,224 beats in both builds. The case clears
the counters before the threads start and reads them after the threads halt.
It fails on any issue-stall cycle, on a replay wait over 12 cycles, when fewer
than 99% of replays fall in the short bin, when no access replayed, when the
bins do not add up to REPLAYS, or when the DMA was no longer busy when the
threads halted. It prints the channel's STATUS at the halt, so a refused
descriptor shows as CFG_ERROR.

The interface chapter does not give the bounds of the replay wait bins. The
case assumes that WAIT_SHORT counts waits of up to 3 cycles, so the 99th
percentile is within 3 cycles exactly when WAIT_SHORT holds at least 99% of
REPLAYS. If the LSU sets another bound, this check measures a different
percentile.

``kern_dma`` sets MAX_LEN to 63 and moves 64 rows on channel 0, first inbound
into the data memory and then from there out to a second system area. The rows
are sized from the build. A row is 1/64 of the data memory (4 KiB in the large
build and 2 KiB in the small one), the local stride is one row, so the rows
fill the data memory from address 0, and the system stride is two rows. The
system rows start 4 bytes past a bus word, so each row touches 65 bus words
and is moved as one burst of 64 beats and one of a single beat. In the large
build the 4 KiB boundary and MAX_LEN end the long burst together, and in the
small build MAX_LEN alone does. Each direction therefore takes 4,160 beats in
both builds.

The case reads DMA_BEATS and CYCLE_LO once the first sixteenth of the beats
has passed and again before the last sixteenth, so the first burst's latency
and the drain are outside the window. It fails when the busy share is under
90% in either direction, when a transfer does not end with DONE alone, or
when DMA_BEATS does not grow by exactly 4,160 in each direction. At the end it
prints each direction's beats and STATUS. It also compares row 16 in each
direction with the memory model. A transfer that has not reached the end of
its window and gone idle within 32,768 cycles (eight per beat) of its start
fails the case, which prints the beats seen and STATUS, so a refused
descriptor shows as CFG_ERROR instead of running into the cycle watchdog. The
limit is counted in testbench cycles and not by reading STATUS in the wait
loops, because another APB read there would move the measured window.

Results
~~~~~~~

The figures below are from one run of each case with seed 1, as ``make test``
runs them.

.. table:: Target results, measured by ``make test``

   ======================= ============================== ================= ======
   Target                  Figure                         Specification     Result
   ======================= ============================== ================= ======
   SMT issue rate          4.103 operations per cycle     1.6 x best alone  missed
   (``kern_smt``)          together, best alone 3.200
                           (equalizer), ratio 1.282
   Issue stalls            0 cycles                       0                 met
   (``kern_replay``)
   Replay wait, longest    5 cycles                       12                met
   Replay wait, short bin  1,073 of 1,078 (99.54%)        99% within 3      met
   DMA busy, inbound       100.0% over 3,582 cycles       90%               met
   DMA busy, outbound      99.6% over 3,597 cycles        90%               met
   ======================= ============================== ================= ======

.. table:: Operations per cycle of each kernel alone, measured by ``make test`` (``kern_smt``)

   ========== ==========
   Kernel     Alone
   ========== ==========
   FIR        2.819
   equalizer  3.200
   gold       1.900
   butterfly  2.445
   ========== ==========

The four kernels share the V0 and V1 pair. The FIR and the equalizer use it in
almost every bundle, and the gold kernel and the butterfly use V2 in every
bundle, so two slot groups limit the four together. The kernels are not
reshaped to meet the ratio.

The replay case depends on its seed. The table below gives the list lines
and further seeds run by hand, each with ``dv/run_tests.sh --one`` on the
list line's plusargs and only the seed changed.

.. table:: Replay figures of ``kern_replay`` by build and seed, simulator

   ====== ==== ====== ======== ======= ================ ======= ======
   Build  Seed Stalls Replays  Longest Within 3 cycles  Beats   Result
   ====== ==== ====== ======== ======= ================ ======= ======
   large  1    0      1,071    4       1,068 (99.72%)   4,224   met
   large  2    0      1,138    6       1,118 (98.24%)   4,224   missed
   large  3    0      1,091    4       1,090 (99.91%)   4,224   met
   small  1    0      512      3       512 (100.00%)    4,224   met
   small  2    0      589      4       580 (98.47%)     4,224   missed
   small  3    0      551      5       544 (98.73%)     4,224   missed
   small  4    0      525      3       525 (100.00%)    4,224   met
   small  5    0      491      6       486 (98.98%)     4,224   missed
   ====== ==== ====== ======== ======= ================ ======= ======

The list lines are large seed 1 (``kern_replay``) and small seed 2
(``kern_replay_small``). Beats is DMA_BEATS, read after the threads halted
and the memory was read back. Every run had the channel still busy when the
threads halted. Stalls and the longest wait meet their targets on every
seed, and the short bin misses 99% on some seeds of both builds. The large
seed 1 row differs from the target results above (1,073 of 1,078, longest 5
cycles), which came from an earlier ``make test`` run. That difference was
not traced. The two list lines were also run in Verilator by
``dv/coverage/run.py`` alone. ``kern_replay`` passed with 1,067 of 1,076
replays within 3 cycles (99.16%), and ``kern_replay_small`` missed with 568
of 576 (98.61%), with 0 stalls, a longest wait of 5 cycles and 4,224 beats
in both.

The DMA case was run on both builds with its list lines and further seeds, in
the same way as the replay case.

.. table:: Busy share of ``kern_dma`` by build and seed, simulator

   ====== ==== ============================ ============================ ======= ======
   Build  Seed Inbound window               Outbound window              Beats   Result
   ====== ==== ============================ ============================ ======= ======
   large  1    3,582 in 3,582 (100.0%)      3,583 in 3,585 (99.9%)       4,160   met
   large  2    3,585 in 3,585 (100.0%)      3,582 in 3,582 (100.0%)      4,160   met
   large  3    3,585 in 3,585 (100.0%)      3,582 in 3,582 (100.0%)      4,160   met
   small  1    3,582 in 3,582 (100.0%)      3,583 in 3,585 (99.9%)       4,160   met
   small  2    3,585 in 3,585 (100.0%)      3,582 in 3,582 (100.0%)      4,160   met
   small  3    3,585 in 3,585 (100.0%)      3,582 in 3,582 (100.0%)      4,160   met
   small  4    3,582 in 3,582 (100.0%)      3,582 in 3,582 (100.0%)      4,160   met
   small  5    3,582 in 3,582 (100.0%)      3,582 in 3,582 (100.0%)      4,160   met
   ====== ==== ============================ ============================ ======= ======

The windows give beats over cycles, and Beats is the growth of DMA_BEATS over
each whole transfer, the same in both directions. The list lines are large
seed 1 (``kern_dma``) and small seed 2 (``kern_dma_small``). Every transfer
ended with DONE alone (STATUS 0x2), and row 16 matched in both directions.
The large build's figures for seeds 1 to 3 are the same as before the rows
were sized from the build. A seed gives the same figures in both builds,
which is expected, because both builds issue the same sequence of bursts and
the memory model draws its latencies from the seed. The outbound figure of
seed 1 differs from the target results above (99.6% over 3,597 cycles), which
came from an earlier ``make test`` run. That difference was not traced.

On this machine each kernel case takes 12 to 40 seconds of simulation,
``kern_replay`` about 20 seconds, ``kern_dma`` about 10 seconds and
``kern_smt`` about 60 seconds, all within a ``make test`` run.

Known issues
~~~~~~~~~~~~

``kern_smt`` misses the SMT ratio, as the results show, and
``kern_replay_small`` misses the 99% short bin with its seed. Both are listed
in ``dv/known_issues.txt``. Every other kernel case passes, ``kern_dma_small``
included.

Only ``kern_replay`` and ``kern_dma`` are run in the small build. The four
kernels, ``kern_all4`` and ``kern_smt`` refuse it, because the Gold kernel
takes 32 soft bits per vector and the layouts and the NumPy reference assume
64-byte vectors.

``kern_dma`` used to move 4 KiB rows in both builds, which need 256 KiB of
data memory, so the small build's channel refused the descriptor and the case
waited for beats until the cycle watchdog. A copy of the present case with
the rows set back to 4 KiB was run in the small build with seed 2. It stopped
after 65,556 cycles (the limit of eight cycles per beat for those rows) with
no beat and STATUS 0x8 (CFG_ERROR), and failed. In the small build the long
burst of a row ends at MAX_LEN, so this case does not reach the 4 KiB
boundary there. The busy share is at or near 100% on every seed, so the case
shows that the target is met but says little about the margin.

Formal proofs
-------------

SymbiYosys proves, at small sizes, the properties that random simulation
reaches least reliably: ordering, exclusive ownership, nothing lost or
duplicated, and progress within a bound. Each job reads the RTL unchanged
through a property wrapper (``dv/formal/gj_<module>_props.sv``) that
instantiates the module, models its interface contract and states the
properties. The wrapper starts every proof in reset and then leaves
``rst_ni`` free, so resets in mid-operation are part of every proof.

You run every job with ``make formal``. The script ``dv/formal/run.sh`` runs
every task of every job in parallel (``GJ_FORMAL_JOBS`` tasks at a time, all
cores by default), reads each task's own status and fails when any task ends
in anything but PASS. An error, an undecided engine and a task that runs
past ``GJ_FORMAL_TIMEOUT`` (1,800 seconds by default) are failures. Logs are
placed under ``build/formal/``.

Property form
~~~~~~~~~~~~~

The prover reads SystemVerilog through ``read_slang`` with ``SYNTHESIS`` and
``FORMAL`` defined, so the modules' own assertion blocks are left out. It
accepts only immediate assertions and clocked ``assert property`` statements
of one expression. Every property is therefore written as one expression
with reset folded in (``!rst_ni || ...``), and history that a concurrent
property would express with ``$past`` is kept in registers of the wrapper.
The DMA wrapper states its facts as immediate assertions in the proof, so
that they are checked on the current cycle and induction over one cycle
needs a depth of 1. In the simulator the same facts are clocked assertions.

Each wrapper also states its properties as concurrent SVA under the
``GJ_SVA`` define. A testbench per wrapper drives random legal traffic with
a reset in mid-traffic, runs both forms and the wrapper's assumptions as
assertions in the simulator, and fails unless the corners that the
properties speak about were reached. Clock, reset, the mid-run reset, the
watchdog and the pass or fail ending come from one shared bench module
(``dv/formal/tb_props_bench.sv``). These tests are listed in
``dv/tests/signoff.list`` (FIFO, arbiter, scheduler) and
``dv/tests/formal_sva.list`` (control unit, scoreboard, DMA) and run with
``make test``. The load-store unit's properties are bound to the unit in its
own testbench instead (``dv/tests/formal_lsu.list``, see Load-store unit
proofs).

Jobs
~~~~

.. table:: Formal jobs

   ========= ================================================ ========== =========
   Job       Module and sizes                                 Engine     Bound
   ========= ================================================ ========== =========
   fifo      ``gj_fifo``, 3 and 4 entries of 4 bits           abc pdr    unbounded
   rr_arb    ``gj_rr_arb``, 3, 4 and 5 requesters             abc pdr    unbounded
   sched     ``gj_sched``, 4 threads and 2 threads            abc pdr    unbounded
   ctrl      ``gj_ctrl``, 2 threads and 4 threads, with the   abc pdr    unbounded
             host on APB as a further requester
   dec_sb    ``gj_dec_sb``, 2 registers (one load target, one abc pdr    unbounded
             accumulator), up to 6 writes in flight to each
   dma       ``gj_dma`` in the small build, 2 active channels smtbmc     unbounded
             of the 8, single-beat bursts, all 16 read slots  bitwuzla
             and 8 write bursts
   lsu       ``gj_lsu``, 2 threads of 2 credits, 2 banks of   abc pdr    unbounded
             2 lines, 2 return lanes, 32-bit data
   ========= ================================================ ========== =========

DMA proof
~~~~~~~~~

The DMA properties are not inductive on their own, so the wrapper adds
facts that hold in every reachable state and proves them with the
properties, by induction over one cycle (k-induction of depth 1). The facts
fall into layers. Each layer is proved in a task of its own with the facts
of the earlier layers assumed, so no task assumes what it helps to prove.

.. table:: DMA fact layers

   ========= ================================================================
   Task      Facts
   ========= ================================================================
   walker    every channel is in a defined state, a busy channel has MAX_LEN
             0, an offered burst is one beat long and comes from a channel in
             RUN or DRAIN, a channel in LIMIT holds its row length as the row
             remainder, a channel in RUN has a nonzero row length and
             remainder, and channels 2 to 7 stay idle
   writes    the write book and the 8-write limit, and the channels' write
             counts sum to the engine's own count, which never exceeds 8
   slots     a busy read slot holds a one-beat burst, and the inbound beat
             stage holds only last beats and is empty in the cycle after
             reset
   read_*    the read slot lists (below) and the read book, in four parts
   limits    the 16-read limit
   channels  the idle rule and the stop rule, a channel before RUN holds no
             slot, write count or offer, an address waiting on AR or AW
             belongs to a channel of that direction, and after a stop the
             bursts accepted, waiting and offered add up to at most two
   ========= ================================================================

The read slots form one linked list per channel inside ``gj_dma_rx``. The
wrapper numbers every slot in its channel's issue order and counts each
channel's retired bursts, so a busy slot's place in its list is its number
less that count. The read layer states that every busy slot sits at a
place below its list's length, that no two busy slots of one channel share a
number, that each list's head and tail are busy slots of that channel at the
first and last places, that every other busy slot links to a busy slot one
place further, that the lists together hold exactly the busy slots, and
that the per-channel beat index is 0.

One induction step over the whole read layer did not finish in runs of 13
minutes under the machine's load, so the layer is proved in four parts:
``read_books`` (read book, heads, tails and the slot total),
``read_links_low`` and ``read_links_high`` (the links of slots 0 to 7 and 8
to 15) and ``read_places`` (places and distinct numbers). A part assumes the other
facts of its layer only on the previous cycle, so together the parts still
show that all facts of one cycle imply all facts of the next, and the base
case is the reset state.

The proof tasks replace parts of the design that the properties do not
depend on with free values (cut points): the walker's address registers
(``cur_sys_q``, ``row_sys_q``, ``cur_local_q``, ``row_local_q``), the
descriptor extent check (``local_end``), the inbound merge masks
(``merge_mask``, ``spill_mask``) and the outbound data path's full flag
(``full_o``). A cut point only adds behaviour, so a property proven with it
holds for the design. The cover task reads the design without cut points.

Every job also has a cover task (smtbmc with yices; 12 cycles for ``fifo``
and ``rr_arb``, 16 for ``sched``, ``dec_sb`` and ``dma``, 20 for ``ctrl``)
that must reach the wrapper's cover statements. It shows that the corners
behind the proofs can be reached under the assumptions, so a proof cannot
pass only because the assumptions exclude all traffic.

Properties
~~~~~~~~~~

Every property below is proven.

.. table:: Properties of the formal jobs

   ========= ==================================================================
   Job       Property
   ========= ==================================================================
   fifo      ``count_o`` equals the fill level of a reference queue, and
             ``full_o`` and ``empty_o`` are asserted exactly when it is full or
             empty
   fifo      while not empty, ``data_o`` equals the oldest word of the
             reference queue, so no word is lost, duplicated or reordered
   rr_arb    the grant is one-hot or zero, and only requesters are granted
   rr_arb    a pending request always produces a grant
   rr_arb    a held request is passed over by at most N-1 advancing grants to
             other requesters
   sched     a thread issues only when it is ready, running, not redirected,
             not blocked behind a control bundle and holds enough credits
   sched     every issued bundle appears whole in RD on the next cycle: each of
             its operations exactly once, on its encoded slot or that slot's
             twin, with its own opcode, and no RD slot carries an operation of
             a thread that did not issue
   sched     the scheduler's credit count equals 16 less the credits held in
             RD, EX1 and the LSU, counted from the ports, and never exceeds 16
   sched     a thread whose bundle stays issuable is issued at the latest
             after ``wait_bound + threads`` cycles without issue
   ctrl      a semaphore has at most one owner: a SEMTAKE commits and a host
             SEMn read takes the flag only while no thread and not the host
             holds it, never both in one cycle, and SEM_FLAGS equals the
             owner model at every cycle
   ctrl      a SEMGIVE frees its semaphore whoever holds it, the host or
             another thread included, as the ISA chapter specifies, unless the
             host writes that semaphore in the same cycle
   ctrl      SEMGIVE and BARRIER commit only with the thread's replay buffer
             empty
   ctrl      a BARRIER completes a round only when every other thread of its
             mask sleeps at a BARRIER with its arrival standing, so a withdrawn
             arrival (interrupt, halt, soft reset or wake) never releases a
             round
   ctrl      a BARRIER with an empty replay buffer is withdrawn only when it
             holds no release and some other thread of its mask has not
             arrived, so the round completes exactly when the last one arrives
   ctrl      a released thread asleep at the barrier leaves the sleep in the
             next cycle
   dec_sb    ``ready_o`` is high exactly when, for every operand, each write in
             flight to that register lands by the reading cycle (EX1, or EX3
             for a late accumulator read), each write in flight to a
             destination lands strictly before the new write, and no load to
             a destination is unresolved or waiting on a replay
   dec_sb    writes to one register land in issue order and never two in one
             cycle, replayed loads included
   dma       read bursts in flight never exceed 16 and write bursts never
             exceed 8, counted from the AXI handshakes
   dma       each channel's own count of outstanding write bursts
             (``chan_writes_q``) equals the bursts issued on AW less the B
             responses taken, counting a burst from the cycle its address is
             presented, so every write burst is retired by exactly one
             response
   dma       the same for read bursts (``list_count_q`` of the inbound
             slots against AR and the last R beats), counting a read until
             its beat leaves the inbound beat stage
   dma       a channel that is not busy has no burst in flight, so an error or
             an abort ends the transfer only after its outstanding bursts
             return
   dma       at most two bursts of a channel are accepted on AR or AW after an
             R or B error response or an abort write to it
   ========= ==================================================================

Disjoint slot sets follow from the scheduler's RD property. Two bundles that
claimed one slot would leave one of their operations out of RD.

The scoreboard model keeps every write in flight in a tracker of its own
with its landing cycle, where the RTL keeps only the latest write per
register. A write of latency L issued in cycle p lands at the end of cycle
``p + 2 + L``. A load lost in its EX2 cycle lands three cycles after its
replay grant. Both reports arrive a cycle after their event, and the model
applies each in the cycle it arrives as of the cycle before.

Assumptions
~~~~~~~~~~~

The assumptions are the interface rules of each module and nothing else.

* ``gj_fifo``: no push while full and no pop while empty.
* ``gj_sched``: every valid operation carries its own thread and encoded
  slot, ``num_mem`` counts the valid M0 and M1 operations, ``share`` and
  ``wait_bound`` stay constant after reset, the LSU returns only credits that
  have passed EX1 without a kill, and ``wait_bound`` is at most 3 in the
  proof (16 in the simulation test). A killed or redirected thread restarts
  its wait count.
* ``gj_ctrl``: the control outcome names a thread of the build, has a
  defined kind and belongs to a control bundle in that thread's EX2, and no
  younger bundle of a thread enters RD while its control bundle is in EX1 or
  EX2, as the scheduler's block guarantees. APB keeps to its protocol, in that
  the access phase follows every setup phase with the same request.
  Interrupts, faults and the replay-empty flags are free.
* ``gj_dec_sb``: only a ready bundle issues, latencies are 1 to 4 with loads
  at 4, loads target the first register and late reads the second, a loss
  report comes only in the cycle after a load's EX2 cycle and a landing
  report only for a load waiting on a replay.
* ``gj_dma``: register writes and MTCR reach channels 0 and 1 only, every
  CTRL write sets MAX_LEN to 0, so every burst is one beat, R beats carry
  RLAST, and R and B responses come only for an ID with a burst
  outstanding. Ready signals, response timing and IDs, error responses and
  the bank grants are free. The proof tasks also leave the cut points of
  the DMA proof section free.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``ctrl``: the semaphore model follows the flags, not the program, so it
  does not show that a program's critical sections exclude each other, only
  that the flag is never taken twice. The same-cycle race of a BARRIER
  completion and a sleep exit of another member is ordered completion first
  (the member's arrival counts in that cycle), which the RTL does. Debug
  access, the register map and run control are not proven.
* ``dec_sb``: the proof covers one thread's scoreboard. The decode masks that
  feed it (P0, illegal bundles) are left out, and killed writes are counted
  as landing, as the RTL counts them, so the no-needless-stall direction
  holds relative to that choice.
* ``dma``: bursts are one beat, so the inbound beat counting of longer
  bursts is not covered, and six of the eight channels stay idle. Two
  channels are the fewest at which two lists share the 16 read slots, which
  is where a stale tail pointer of an empty list could link a slot of the
  other channel. The slots and the 8 write bursts stay at full size, because
  the limits are the specification's figures. The walker's addressing, the
  descriptor extent check, the inbound merge and the outbound data path are
  cut points, so the proofs say nothing about addresses, data or the
  configuration error. The 16-read and 8-write limits are reached in the
  simulation test, not in the cover task, whose depth of 16 cycles reaches
  4 reads and 2 writes in flight.
* ``lsu``: see Load-store unit proofs.

Load-store unit proofs
~~~~~~~~~~~~~~~~~~~~~~

The job ``lsu`` proves the load-store unit at the smallest sizes at which
its requests collide. The unit's sizes are package constants, so the job
reads a copy of the shared package that ``dv/formal/lsu_pkg.sh`` writes to
``dv/formal/gj_pkg_lsu.sv``, with two banks of two lines, one replay and one
holding entry per thread (two credits) and two return lanes. The unit is
built with two threads and 32-bit data, and ``run.sh`` fails when the
committed copy no longer matches the generator's output. The replay
counters are replaced by an empty module of the same ports
(``dv/formal/gj_lsu_perf_cut.sv``), because they need eight entries or more
and no property reads them.

The properties are stated in ``gj_lsu_check``. It keeps books of its own
from the unit's allocation, grant and free events: a free-credit count per
thread, a live and an unfinished flag per entry, the lines each entry has
left, the order in which entries were taken and each entry's wait. An entry
finishes at the grant of its last line, or at its lane claim when it waits
only for a lane. Each group below is proved in a task of its own. The
books task assumes nothing beyond the interface rules, and every other task
assumes the books. The order, progress and bound tasks also assume the
waits, and the bound task assumes the progress facts as well. No task
assumes a group whose proof assumes that task's own group.

.. table:: Properties of the ``lsu`` job

   ========= ==================================================================
   Task      Property
   ========= ==================================================================
   books     for every thread, free credits, held entries and the entries
             freed in the last cycle add up to the thread's credits (2 here,
             16 at full size), with the free credits counted from the
             requests and ``credit_ret_o``
   books     an entry is taken only while free and only from its own
             thread's entries, and two entries taken in one cycle differ
   books     an entry is freed only while live, after its last line, and a
             load entry only after it has finished
   books     an entry finishes only once, with no line left
   books     each line of an access reaches its bank exactly once: a replay
             grant only for a line still to do, never two banks for one line,
             and a new access that completes in EX2 uses every line it has
   books     the entries' pending flags and age matrix equal the books
   waits     an entry with lines left waits for every older entry of its
             thread that has lines left, overlaps it and makes a store pair
             with it, and waits for no other entry
   order     no line of an access reaches its bank while an older access of
             its thread, held in an entry or on the other slot of its bundle,
             still has a line to do that overlaps it, when one of the two is
             a store
   progress  the oldest unfinished entry finishes in every cycle unless a
             DMA stream or the host at its starvation bound takes a bank it
             needs, or, in the cycle after its EX2, a killed access of
             another thread from the same cycle holds the bank's pick
   progress  each DMA stream takes a bank by force at most once in any four
             cycles, and the host at most once in any 16
   bound     every entry finishes within 17 cycles of its EX2, the LSU
             chapter's formula for 4 entries (job ``lsu_open``, not proven)
   ========= ==================================================================

The progress facts, the entry count that the credits give and the
allocation order are the steps on which the LSU chapter's replay bound
rests. The bound itself is the task ``bound`` of the job ``lsu_open``, which
``make formal`` does not run. It assumes every group above and was stopped
undecided after 17 minutes of the prover under a load average of about 65,
so the sum of the steps is shown by the argument in the LSU chapter and by
the simulation tests, not by a proof.

The assumptions are that the proof starts in reset, that requests come from
threads 0 and 1, that no thread sends more requests than it has free
credits, and that a DMA stream or the host that loses a bank holds its
request, line and direction until granted. Addresses, sizes, kinds, slots,
guards, kills, data and the agents' requests are otherwise free, and
``rst_ni`` is free after the first cycle. The unit checks no protection, so
the proofs have no regions.

The proofs leave out the following.

* Data. Loaded values, forwarded store data, merges and lane data are
  checked by the LSU testbench's program-order memory model, not here. A
  forwarded load is taken to have no line, so the choice of its source store
  is not proven.
* The sizes of the builds. Eight banks, 16 entries a thread, four lanes and
  four threads are not proven. With two entries a thread, a bundle whose
  older access waits behind a third entry of its thread cannot occur in the
  proof.
* Order is checked against the span that the entry records (line, offset,
  size and kind), so a fault that records a wrong span in the entry is seen
  only by the testbench's data checks.
* Faults, the loss and landing reports, ``replay_empty_o``, the DMA and host
  read returns and the counters.

The same checker runs at full size in simulation, bound to ``gj_lsu`` in the
LSU testbench by ``dv/formal/tb_lsu_props.sv``, where its properties are
concurrent SVA. ``dv/tests/formal_lsu.list`` runs it on random traffic with
kills and faults, on same-bundle pairs and on the directed cases. Each run
prints the entries taken, the replayed lines, the entry cycles spent
waiting for an older entry and the longest wait against the bound.

``make formal`` was run once on this job's final form with 8 tasks at a
time, while the machine carried a load average of 48 to 81 from other work.
Every ``lsu`` task passed, in the wall-clock times below. The run as a whole
took 1,800 seconds and failed, because ``sched`` large ran out of time at
1,800 seconds under that load. Earlier runs of these tasks on slightly
earlier forms of the properties, three or four at a time while other work
also loaded the machine, took 131 seconds (books), 244 to 411 (waits), 122
(order), 616 (progress) and 152 (cover). The target of adding
at most about two minutes to ``make formal`` on an idle machine was not
measured, and the progress and waits tasks alone are likely to exceed it.
A later run of ``make lint test elab formal mutants`` on a machine with a
load average of about 25 to 45 proved all 30 tasks of ``make formal`` in
548 seconds.

After the registered credit return, the registered loss and landing
reports, the one-hot age reads of the lane ranks and the forced agent banks
from the last cycle's lines, every ``lsu`` task was run again through
``dv/formal/run.sh --one`` and passed: books in 1,823 seconds (under a load
average above 100), order in 201, progress in 356, waits in 138 and cover in
64. The ``dec_sb`` tasks with the registered reports passed too, regs2 in
3,257 seconds and regs2_cover in 142, both under a load average near 100.
``make formal`` as a whole was not run.

After the unit was split into modules, which changed no logic, every
``lsu`` task was run again through ``dv/formal/run.sh --one``, one task at a
time beside a synthesis run, under a load average of about 30, and passed:
progress in 642 seconds, books in 70, waits in 255, order in 101 and cover in
84. ``make formal`` as a whole was not run on the split.

The small build's entry reads were then limited to its two threads, and the
bank of a line moved to a package function. Every ``lsu`` task was run
again through ``dv/formal/run.sh --one``, two tasks at a time under a load
average of about 20, and passed: waits in 202 seconds, books in 60,
progress in 300, order in 62 and cover in 49. The ``lsu_open`` job and
``make formal`` as a whole were not run.

.. table:: ``lsu`` tasks in ``make formal``

   ========= ====== ========
   Task      Result Time (s)
   ========= ====== ========
   books     PASS   376
   waits     PASS   1,032
   order     PASS   363
   progress  PASS   1,250
   cover     PASS   426
   ========= ====== ========

The cover task (depth 12) reaches a full replay buffer, a forced agent grant
over a replay pick, an entry finishing in the cycle another is taken, a
lane-only entry claiming a lane beside a bank grant, an entry waiting for an
older one while a bank is granted, and a wait of 5 cycles.

.. table:: Simulation tests of the ``lsu`` properties (``make test``)

   ======================== ======= =============== ==================== ============
   Test                     Entries Replayed lines  Entry cycles behind  Longest wait
                                                    an older entry
   ======================== ======= =============== ==================== ============
   ``formal_lsu_sva``       2,105   2,538           0                    5
   ``formal_lsu_pairs_sva`` 3,793   4,970           247                  10
   ``formal_lsu_dir_sva``   551     756             275                  32
   ======================== ======= =============== ==================== ============

All three pass. The random test never places an entry behind an older one,
so its order and wait properties are exercised only by the other two.

Planted faults
~~~~~~~~~~~~~~

These deliberate test bugs were applied to copies of the RTL outside the
repository to show that the new properties can fail. None is kept.

.. table:: Planted faults

   ============================================= ============================================
   Fault                                         Seen
   ============================================= ============================================
   ``gj_dec_sb``: a source may read a write that ``dec_sb`` fails at step 3, and
   lands one cycle after EX1 (``ReadEx1`` 3)     ``formal_dec_sb_sva`` fails
   ``gj_dec_sb``: the destination check ignores  ``formal_dec_sb_sva`` fails (ready and
   the pending landing cycle                     landing order), the proof was not run
   ``gj_ctrl``: an arrival stays when its thread ``ctrl`` small fails at step 17, and
   leaves the sleep                              ``formal_ctrl_sva`` fails
   ``gj_dma``: a channel counts as idle with     ``dma`` channels fails in its induction
   write bursts outstanding                      step, and ``formal_dma_sva`` fails (idle
                                                 rule)
   ``gj_dma_rx``: a new slot is linked behind    ``dma`` read_links_high fails in its
   the stale tail of an empty list               induction step, and ``formal_dma_sva``
                                                 fails (slot link)
   ``gj_lsu``: a new entry records no wait for   ``lsu`` waits fails at step 6, and
   older entries of its thread                   ``formal_lsu_dir_sva`` fails, while
                                                 ``formal_lsu_sva`` and
                                                 ``formal_lsu_pairs_sva`` pass
   ``gj_lsu``: a killed access does not count    ``lsu`` books fails at step 3 (credits),
   in the credits returned                       and ``formal_lsu_sva`` fails
   ============================================= ============================================

A failed induction step of depth 1 does not show that the fault is reached
from reset, only that the facts no longer carry over one cycle. The
simulation test shows for both DMA faults that a real trace breaks them.

Planted faults in copies of the scheduler (a pair allowed three operations,
urgency one cycle late) and of the FIFO (a read pointer that wraps early)
made those proofs fail when they were added.

Results
~~~~~~~

``make formal`` was run once with ``GJ_FORMAL_JOBS=4`` while the machine's
8 cores carried a load average of 45 to 64 from other work, with a limit of
900 seconds per task. It took 1,937 seconds. Thirteen tasks passed and four
ran out of time. Those four were then run again through the same script
(``dv/formal/run.sh --one``), two at a time, with the limit of 1,800
seconds that ``run.sh`` now sets, while the load fell from 37 to 12, and
passed. Every figure below is wall-clock time under such load, so it says
little about an idle machine, and the target of about 8 minutes for the
whole run on 8 cores was not measured.

.. table:: Results of ``make formal``

   ========= ============================= ====== ===========================
   Job       Task                          Result Time (s)
   ========= ============================= ====== ===========================
   fifo      depth3, depth4, depth4_cover  PASS   18, 45, 8
   rr_arb    n3, n4, n5, n4_cover          PASS   9, 10, 13, 8
   sched     large                         PASS   738 (second run)
   sched     small                         PASS   330 (second run)
   sched     large_cover                   PASS   139
   ctrl      small, small_cover            PASS   517, 172
   ctrl      large                         PASS   445 (second run)
   dec_sb    regs2                         PASS   461 (second run)
   dec_sb    regs2_cover                   PASS   19
   dma       write_book, cover             PASS   710, 488
   ========= ============================= ====== ===========================

The four ``dma_open`` tasks were run with a limit of 3,000 seconds under
the same load and all four ran out of time, so they were undecided. The
layered DMA proof below replaced them.

These runs were made before later changes to the control unit and the DMA
(debug register access, address requests taken only into an empty
register, the read error reported at the beat). On the RTL with those
changes, ``ctrl`` small and large, ``dec_sb`` regs2 and ``dma`` write_book
were run again through ``dv/formal/run.sh --one``, four at a time, and
passed in 220, 344, 383 and 188 seconds, and the cover tasks ``ctrl``
small_cover and ``dma`` cover passed in 42 and 84 seconds. The scheduler
also changed. Its ``large`` and ``small`` tasks passed again in 703 and 105
seconds, and its simulation test ``formal_sched_sva`` passes.

The DMA job was then rebuilt as the layered proof described above. Its ten
tasks were run through ``dv/formal/run.sh --one``, five at a time, while the
machine's 8 cores carried a load average of 50 to 65 from other work, with
the limit of 1,800 seconds per task. All ten passed. The process time is
the CPU time that SymbiYosys reports for the task and its solvers, and says
more than the wall-clock time under that load.

.. table:: Results of the DMA tasks

   ================== ====== ============== ================
   Task               Result Wall clock (s) Process time (s)
   ================== ====== ============== ================
   walker             PASS   86             9
   writes             PASS   123            13
   slots              PASS   88             10
   read_books         PASS   461            52
   read_links_low     PASS   636            73
   read_links_high    PASS   615            71
   read_places        PASS   672            82
   limits             PASS   98             13
   channels           PASS   147            19
   cover              PASS   222            44
   ================== ====== ============== ================

The nine proof tasks and the cover task take 386 seconds of process time
together. The former ``write_book`` task took 35 seconds of CPU time when it
was run once more before the rebuild, and the former cover task was not
measured again. Spread over 8 jobs beside the scheduler's large task, the
longest of ``make formal``, the difference is an estimated 45 seconds or
less for the whole run, inside the 2 minutes that the DMA may add. This is
an estimate from process times. ``make formal`` as a whole was not run
again, because no other job changed and the loaded machine would not have
given a figure for an idle one.

The DMA's offer reload and registered outbound request, and the control
unit's registered beat count and split cycle counter, changed both jobs
again. Their tasks were then run through ``dv/formal/run.sh --one``, two or
three at a time, while the machine carried a load average of 70 to 135.
Every task passed. Two ran past the limit of 1,800 seconds in their first
run (``dma`` read_places, ``ctrl`` large) and passed when run again with a
limit of 4,800 seconds, so under that load the default limit of ``make
formal`` would have failed them. ``make formal`` as a whole was not run.

.. table:: DMA and control unit tasks after the timing changes

   ============================= ====== ============== ================
   Task                          Result Wall clock (s) Process time (s)
   ============================= ====== ============== ================
   ``dma`` walker                PASS   165            10
   ``dma`` writes                PASS   209            14
   ``dma`` slots                 PASS   173            10
   ``dma`` read_books            PASS   690            48
   ``dma`` read_links_low        PASS   762            67
   ``dma`` read_links_high       PASS   664            67
   ``dma`` read_places           PASS   1,215          213
   ``dma`` limits                PASS   513            17
   ``dma`` channels              PASS   554            24
   ``dma`` cover                 PASS   763            49
   ``ctrl`` small                PASS   889            73
   ``ctrl`` small_cover          PASS   258            17
   ``ctrl`` large                PASS   1,964          181
   ============================= ====== ============== ================

The process time of ``read_places`` grew from 82 to 213 seconds, and the
cause was not looked into.

Read error stop
~~~~~~~~~~~~~~~

A bounded run of the stop property first found that a channel issued three
bursts after a read error response, and more while the bank grant was held
back, because the error was reported only when the beat left the inbound
beat stage. The DMA now reports a read error when the beat is accepted. The
stop property counts read errors, and ``formal_dma_sva`` passes with them.
The stop property is now proven by the ``channels`` task.
