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

.. table:: Testbench components

   ==================== ======================== =============================================================
   Component            File                     Contents
   ==================== ======================== =============================================================
   AXI4 memory          ``dv/bfm/gj_axi_mem_bfm.sv``  DMA subordinate at either width, random ready on AW, W and
                                                 AR, random valid gaps on R and B, 20 to 200 cycles per burst,
                                                 SLVERR on a chosen address range, out-of-order reads across IDs
   AXI4 host            ``dv/bfm/gj_axi_host_bfm.sv`` 64-bit manager with INCR, WRAP and FIXED bursts, narrow
                                                 strobes and random BREADY and RREADY
   APB4 manager         ``dv/bfm/gj_apb_bfm.sv``      read and write tasks that return PSLVERR
   Interrupt sources    ``dv/bfm/gj_irq_bfm.sv``      pulses on ``irq_i`` by task or at random
   Assembler            ``dv/tb/gj_asm_pkg.sv``       one encoding function per operation class, bundle builder,
                                                 packing into 256-bit fetch packets
   Reference model      ``dv/model/gj_ref_pkg.sv``    one thread per object, commit trace and memory image
   Vector generator     ``dv/model/ref_vectors.py``   py3gpp Gold sequences and NumPy fixed-point kernel results,
                                                 written under ``build/`` when a test starts
   Program generator    ``dv/gen/gj_gen_pkg.sv``      random latency-honoring schedules from fixed seeds
   Test cases           ``dv/tb/gj_tests_pkg.sv``     directed programs and random mixes, selected by ``+test=``
   Trace monitor        ``dv/tb/gj_trace_mon.sv``     commit-trace collection and comparison per thread
   ==================== ======================== =============================================================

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

Reference model
---------------

The model runs one bundle at a time. All operations of a bundle read their
sources first, memory accesses then take effect in encoded slot order (M0
before M1), and register writes follow. A bundle that breaks a bundle rule,
runs past program memory, lies outside every execute region, or holds a
misaligned or unpermitted access writes nothing and stops the thread with
the fault code of the ISA chapter. For each thread the model records:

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

.. table:: Cover points and where they are reached

   ================================================== ============================================
   Cover point                                        Case
   ================================================== ============================================
   every defined operation of every slot               scalar_ops, control_ops, memory_ops,
                                                       gold_ops, random_*
   guard true and false on every slot                  scalar_ops, random_*
   stop bit on every slot                              random_*
   loop counts 0, 1, 2 and 3, two levels nested        control_ops
   vector access aligned, unaligned, over the top      memory_ops, cc_wrap_top
   M0 and M1 overlap in both orders with a lost line   dr1_slot_order
   load lost with consumer at latency 4                dr2_lost_load
   write-after-write of latencies 3 and 1              dr8_mac_move_waw
   replay buffer full for one thread                   dr7_replay_fill
   replayed store then same-line load                  cc_replay_store_load
   DMA error response                                  not reached yet
   reset in mid-traffic, access in the first cycle     bfm_selftest (bus models only)
   ================================================== ============================================

Status
------

The design does not yet elaborate, because several units have no RTL, so no
case of ``tb_top`` has run and none is registered in ``dv/tests/top.list``.
The APB register offsets and host windows in ``tb_top`` are placeholders
until the interface chapter gives them. The zero-stall checks read a
per-thread stall counter at a placeholder offset for the same reason. These
are not written yet: a DMA case with error injection, the interrupt on the
last bundle of a buffered loop, the protection fault with MACs in flight and
other threads replaying, reset of the whole block in mid-traffic with an
access in the first cycle after it, and a checker that the generated
programs honor the latencies on every executed path.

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
not tested, because the control unit does not provide it.
