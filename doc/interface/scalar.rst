Scalar unit and address generation
==================================

The scalar unit (``gj_scalar``) holds the scalar and predicate registers of
every thread and serves their values to all eight slots. It also executes S0,
S1 and the C slot. The address generation unit (``gj_agu``) holds the address
and modifier registers, computes the addresses of M0 and M1 and sends their
memory requests to the LSU. Both units take their operations from ``rd_op``
on physical slots and follow the result timing of the microarchitecture
chapter. This section gives what you need beyond the ISA and microarchitecture
chapters to drive or check either unit at its ports.

Scalar unit
-----------

Every thread has 32 scalar registers of 32 bits and predicates P1 to P7. P0
is not stored. It reads as 1 and writes to it are dropped. All of them are
flip-flops without reset, so you must write a register before its first read.

.. table:: Ports of ``gj_scalar``

   ==================== ====== ========================================== ====================================================
   Port                 Dir    Type                                       Use
   ==================== ====== ========================================== ====================================================
   ``clk_i``            in     ``logic``                                  clock
   ``rst_ni``           in     ``logic``                                  active-low reset
   ``rd_op_i``          in     ``gj_op_t [8]``                            operations in RD, one per physical slot
   ``kill_i``           in     ``logic [threads]``                        commit decision of the cycle, per thread
   ``ex1_guard_o``      out    ``logic [8]``                              guard of each slot in EX1
   ``ex1_sa_o``         out    ``logic [8][32]``                          scalar source A of each slot in EX1
   ``ex1_sb_o``         out    ``logic [8][32]``                          scalar source B of each slot in EX1
   ``v2_swb_i``         in     ``gj_swb_t``                               scalar result of V2, in its write cycle
   ``v2_next_i``        in     ``gj_lane_t``                              destination of ``v2_swb_i`` one cycle ahead
   ``lane_i``           in     ``gj_lane_t [4]``                          load return lanes, scalar when ``vector`` is low
   ``lane_next_i``      in     ``gj_lane_t [4]``                          ``lane_i`` one cycle ahead, without the data
   ``lane_data_i``      in     ``logic [4][vec_bits]``                    lane data, bits 31:0 used
   ``ctl_o``            out    ``gj_ctl_t``                               control outcome in EX2
   ``cr_rd_thread_o``   out    ``logic [2]``                              thread of the MFCR in EX1
   ``cr_rd_num_o``      out    ``logic [8]``                              control register number of the MFCR in EX1
   ``cr_rdata_i``       in     ``logic [32]``                             control register value, same cycle
   ==================== ====== ========================================== ====================================================

Operand service
~~~~~~~~~~~~~~~

For every slot the unit reads ``sa``, ``sb`` and the guard predicate
``gpred`` of ``rd_op_i[slot]`` in RD. A write port that writes the same
thread and register in the same cycle replaces the file value
(write-through). The values are registered, and in EX1 any write port that
writes the same thread and register in that cycle replaces them again (the
EX1 bypass). ``ex1_guard_o[slot]`` is ``P[gpred] XOR gneg`` of the bypassed
predicate and is 0 for an empty slot or one whose thread was killed in RD.
For the C slot the unit also reads the predicates named by ``a[2:0]`` and
``b[2:0]`` in the same way, for the predicate logic operations.

The EX1 bypass is decided one cycle early. In RD the unit compares the
operation's sources with the thread and register that every bypassed port
will carry in the next cycle, and registers the match. For the V2 port and
the lanes these come from ``v2_next_i`` and ``lane_next_i``. For the unit's
own ports they are the destination of the operation in EX1 of S0, S1 and the
C slot and that of the multiply in EX2. In EX1 the unit only selects the
data, as an AND-OR of the ports whose match is set, qualified by the port's
valid bit for its own ports. Two ports meet on one register only when one of
them is killed, and that kill drops the reader too. ``lane_next_i`` must
equal the next cycle's ``lane_i``. ``v2_next_i`` is taken before the commit
decision, so it may name a write that the kill of its thread then drops, and
assertions check both and the matches of the unit's own ports.

The V2 port and the lanes come from other units, and their data drive only
the register file and the EX1 bypass of a reader at the producer's
latency. They are not written through in RD. A reader in RD in their write
cycle registers its match instead, and in EX1 it takes the data from a
register of the port's data, unless the EX1 bypass selects a port of that
cycle, which always belongs to a younger write.

The EX1 outputs are not gated by ``kill_i`` of the EX1 cycle. The operands of
an operation that is killed in its EX1 cycle can carry the value of a killed
producer of the same thread. You must not use them, and no unit does, because
the kill drops that operation too.

Write ports
~~~~~~~~~~~

.. table:: Scalar and predicate write ports, for an operation in RD in cycle r

   ============ ==== ================================ ================ =====================
   Index        File Source                           Write cycle      Gated by ``kill_i``
   ============ ==== ================================ ================ =====================
   0            R    S0 ALU, MOVI, MOVSH              r + 2 (EX2)      in RD, EX1 and EX2
   1            R    S0 MUL, MULH                     r + 3            in RD, EX1 and EX2
   2            R    S1 ALU, MOVI, MOVSH              r + 2 (EX2)      in RD, EX1 and EX2
   3            R    S1 MUL, MULH                     r + 3            in RD, EX1 and EX2
   4            R    C slot, BRL link and MFCR        r + 2 (EX2)      in RD, EX1 and EX2
   5            R    ``v2_swb_i``                     as driven        by the V2 unit
   6 to 9       R    ``lane_i[0]`` to ``lane_i[3]``   as driven        by the LSU
   10           R    debug access                     as driven        none
   0            P    S0 compares                      r + 2 (EX2)      in RD, EX1 and EX2
   1            P    S1 compares                      r + 2 (EX2)      in RD, EX1 and EX2
   2            P    C slot predicate logic           r + 2 (EX2)      in RD, EX1 and EX2
   3            P    debug access                     as driven        none
   ============ ==== ================================ ================ =====================

An operation whose guard is false uses no write port. The multiply registers
its operands in EX1 and forms the whole product in EX2, so its port is valid
in the cycle after EX2 and is already gated by the kill of its EX2 cycle. A kill in that later cycle belongs to a younger bundle and leaves the
multiply result alone.

The debug ports (index 10 of the scalar file, 3 of the predicate file and 2
of the address file) are driven by the control unit while the thread is
halted, as the control unit's section describes. The three register files
are instances of one module, ``gj_regfile``, with a single write block that
takes every port and a registered read of one entry for debug.

The scalar and predicate files take the ports of S0, S1 and the C slot
before the commit decision and apply ``kill_i`` themselves. The kill gates
each such port's thread line ahead of the register decode, so it passes only
the decode on its way to the write enables. The write data are chosen
without the kill, and a port that cannot be killed wins over a killed write
to the same register.

The commit-trace points ``trace_swb`` (11 elements) and ``trace_pwb``
(4 elements) carry the ports in the index order above, after the commit
decision. A lane with ``vector`` high and a predicate write to P0 never
appear there.

Immediates
~~~~~~~~~~

Both units take their immediates from the ``d``, ``a``, ``b`` and ``c``
fields of ``gj_op_t`` (operation bits 17:0) and ignore ``imm``. Decode must
therefore pass these fields unchanged for every S, C and M operation.

Control outcome
~~~~~~~~~~~~~~~

The C slot resolves its operation in EX1 and registers the outcome, which
``ctl_o`` shows in EX2. ``ctl_o.valid`` is high for a control operation
whose thread is not killed in RD, EX1 or in the EX2 cycle itself. BRL is
reported as a branch, like BR, although the ISA gives its link write a
latency. Decode must mark a bundle with BRL as a control bundle, or the
thread would issue past the branch.

.. list-table:: Fields of ``ctl_o`` by operation
   :header-rows: 1

   * - Operation
     - ``kind``
     - ``target``
     - ``loop_level``, ``loop_end``, ``loop_count``
     - ``num``, ``data``
   * - BR, BRL
     - ``CtlBranch``
     - PC + 4 * imm18
     - 0
     - 0
   * - JR
     - ``CtlBranch``
     - Ra[15:0]
     - 0
     - 0
   * - LOOP
     - ``CtlLoop``
     - next PC (body start)
     - bits 17:16, PC + 4 * bits 10:0, Ra[15:0]
     - 0
   * - LOOPI
     - ``CtlLoop``
     - next PC (body start)
     - bits 17:16, PC + 4 * bits 7:0, bits 15:8
     - 0
   * - RTI
     - ``CtlRti``
     - 0
     - 0
     - 0
   * - MTCR
     - ``CtlMtcr``
     - 0
     - 0
     - imm8, Ra
   * - SEMTAKE
     - ``CtlSemTake``
     - 0
     - 0
     - imm8[3:0]
   * - SEMGIVE
     - ``CtlSemGive``
     - 0
     - 0
     - imm8[3:0]
   * - BARRIER
     - ``CtlBarrier``
     - 0
     - 0
     - imm8[3:0] (mask)
   * - EVENT
     - ``CtlEvent``
     - 0
     - 0
     - imm8[4:0]
   * - WAIT, HALT
     - ``CtlWait``, ``CtlHalt``
     - 0
     - 0
     - 0

``taken`` is the guard for every kind. All PC arithmetic wraps at 16 bits.
``data`` carries Ra for every kind, and only MTCR gives it a meaning.

``kind`` is ``CtlNone`` when EX2 holds no control operation, and unlike
``valid`` it is not gated by the kill of the EX2 cycle. If you derive
``kill_i`` from ``ctl_o`` (a SEMTAKE or BARRIER that cannot complete, or a
WAIT), use ``kind`` and ``thread``, because using ``valid`` closes a
combinational loop through this unit.

MFCR drives ``cr_rd_thread_o`` and ``cr_rd_num_o`` from the operation in EX1
and takes ``cr_rdata_i`` in the same cycle. Both outputs follow the C slot
register in EX1 in every cycle, whether it holds an MFCR or not.

Address generation unit
-----------------------

Every thread has address registers A0 to A7 and modifier registers M0 to M7,
32 bits each, as flip-flops without reset. The unit serves the physical M0
and M1 slots, which are ``rd_op_i[3]`` and ``rd_op_i[4]``.

.. table:: Ports of ``gj_agu``

   ==================== ====== ========================================== ====================================================
   Port                 Dir    Type                                       Use
   ==================== ====== ========================================== ====================================================
   ``clk_i``            in     ``logic``                                  clock
   ``rst_ni``           in     ``logic``                                  active-low reset
   ``rd_op_i``          in     ``gj_op_t [8]``                            operations in RD, slots 3 and 4 used
   ``kill_i``           in     ``logic [threads]``                        commit decision of the cycle, per thread
   ``ex1_guard_i``      in     ``logic [8]``                              guards from the scalar unit
   ``ex1_sa_i``         in     ``logic [8][32]``                          Ra of AMOV and MMOV
   ``ex1_sb_i``         in     ``logic [8][32]``                          Rb of AADD, data of scalar stores
   ``ex1_va_i``         in     ``logic [8][vec_bits]``                    data of vector stores
   ``regions_i``        in     ``gj_region_t [threads][8]``               protection regions of every thread
   ``mreq_o``           out    ``gj_mreq_t [2]``                          memory request of each physical M slot in EX2
   ``mfault_o``         out    ``gj_mfault_t [2]``                        fault of each request in EX2, from a register
   ``mreq_data_o``      out    ``logic [2][vec_bits]``                    store data of each request
   ==================== ====== ========================================== ====================================================

The unit reads Aa and Ma (index ``a[2:0]``) in RD with write-through from its
own write ports and completes them in EX1 with the EX1 bypass from the same
ports. It computes the address and the new register value in EX1. Each
source of Aa (the registered read and the two write ports) has its own
address sum, and each pair of a source of Aa and a source of Ma has its own
linear, circular and bit-reversed result. The registered bypass picks then
choose among these at the end of EX1, so a write-back of one slot enters the
other slot's adders straight from its register. Every sum of these
candidates is built on a kept prefix carry tree (``gj_prefix_add``), and the
three-term sums of the circular mode are first reduced to two rows, because
synthesis otherwise folds a plain sum into a ripple chain wherever its own
estimate shows time to spare. The write
port of each slot is valid in EX2 and is written at the end of EX2 unless
``kill_i`` of that thread is high. The commit-trace point ``trace_awb`` has
three elements (M0 port, M1 port, debug port) with index 0 to 7 for address
and 8 to 15 for modifier registers.

Post-update
~~~~~~~~~~~

The linear mode adds the sign-extended increment ``I = Ma[15:0]``.

The circular mode uses the window ``P - 1``, every bit below and including
the highest set bit of ``L - 1``, with ``L = 4 * Ma[31:16]``. The window is
formed before EX1 and registered with Ma. It is formed in RD from the read
of Ma, and for an MMOV beside its write from the scalar operand, so a
consumer one bundle later takes it from the write port's register. Each bit
is a flat compare of ``Ma[31:16]`` (bit i is set when L exceeds 2^i, and
every bit is set when L is 0), which keeps the window short enough for the
late scalar operand. It adds I to
the offset ``Aa & (P - 1)`` and corrects the sum once, by adding L when it is
negative or subtracting L when it is L or above. The result replaces the low
bits of Aa under the window. One correction is enough only while Aa lies
inside its buffer (offset below L) and ``-L < I < L``, as the ISA requires.
Outside these limits the result is defined by this hardware rule, not by a
true modulo. A length of 0 makes the window all 18 bits, so the low 18 bits
advance by I modulo 2^18 and bits 31:18 stay.

The bit-reversed mode adds the bit-reversed Aa[17:0] and the bit-reversed
low 18 bits of the sign-extended I, and reverses the sum back. For an FFT of
N points with samples of S bytes you set ``I = N / 2 * S``, length 0, and
start at a base aligned to ``N * S``. Successive accesses then visit the
samples in bit-reversed order.

Mode 3 is illegal and decode faults the bundle. If it reaches the unit it
acts as linear.

Memory requests
~~~~~~~~~~~~~~~

Every load and store that was not killed in RD or EX1 produces
``mreq_o[slot]`` in its EX2 cycle, with ``exec`` equal to its guard. AMOV,
MMOV, AADDI and AADD never produce a request.

The request is not gated by ``kill_i`` of its own EX2 cycle. The LSU must
apply ``kill_i`` itself, to drop a killed access and return its credit,
because the scheduler returns only the credits of bundles in RD and EX1.

Protection check
~~~~~~~~~~~~~~~~

The unit checks every load and store in EX1 and registers the outcome. RD
forms the offsets of the first and last byte from the operation, and EX1
compares base plus offset with each region bound without forming the address
first. ``mfault_o[slot]`` is valid in the
request's EX2 cycle, so the control unit's commit decision starts from a
register. A request with ``valid`` and ``exec`` set raises ``FaultMisalign``
when a vector address is odd or a scalar address is not aligned to its size.
Otherwise it raises ``FaultData`` unless its first and last byte addresses,
each taken modulo the memory size, both lie in an enabled region of the
thread that grants read (loads) or write (stores). A request with ``exec``
low never faults, and a request killed in RD or EX1 reports nothing.

The check reads ``regions_i`` in the access's EX1 cycle. A thread's own MTCR
blocks its issue until it has passed EX2, so its later accesses always see
the new region. A region written over APB applies to accesses that reach EX1
after the write.

.. table:: Fields of ``mreq_o``

   ============ =====================================================================
   Field        Value
   ============ =====================================================================
   ``valid``    load or store in EX2, not killed in RD or EX1
   ``exec``     guard of the operation
   ``thread``   thread of the operation
   ``enc_m1``   the operation was encoded for M1 (it may run on either physical slot)
   ``store``    STV, STVP and every scalar store
   ``vector``   LDV, STV, LDVP, STVP
   ``size``     0 byte, 1 half, 2 word, and 1 for vector accesses (2-byte alignment)
   ``sign``     LDH, LDB, LDHP, LDBP, and low for every store
   ``addr``     Aa + scaled imm8 for offset forms, old Aa for post-update forms
   ``dest``     field ``d`` (load destination, or the store data register)
   ``pc``       PC of the bundle
   ============ =====================================================================

``mreq_data_o[slot]`` holds ``ex1_va_i[slot]`` for a vector store and
``ex1_sb_i[slot]`` zero-extended for a scalar store. It is only loaded by
stores, so it has no meaning for a load.

Verification
------------

Each unit has its own testbench, which drives ``rd_op_i`` with operations
encoded from the ISA fields and decoded by the testbench's own copy of the
operand ownership table. A reference model in the testbench runs every
bundle in program order and schedules the expected writes, guards, operands,
control outcomes and memory requests to the exact cycle. ``make test`` runs
the lines of ``dv/tests/scalar.list``.

.. table:: Unit tests

   ================= ========================================================================================
   Test              Checks
   ================= ========================================================================================
   ``scalar_ops``    every S operation on S0 and S1 with edge and random values, 32-bit constants
   ``scalar_bypass`` consumers one and two bundles after a latency-1 producer, exactly two after MUL and
                     MULH, two and three after a V2 scalar result, four and five after a lane load, operands
                     for V, M and C slots, vector lanes leaving scalar registers alone
   ``scalar_guard``  a compare and a predicate logic operation guarding the next bundle on four slots,
                     both polarities (design review DR-3, bypass part)
   ``scalar_kill``   kill in RD, EX1 and EX2 and one cycle after EX2, with a multiply, BRL and MFCR, while
                     another thread runs on
   ``scalar_ctl``    BR, BRL, JR, LOOP, LOOPI and every other control kind on ``ctl_o``, MFCR through a
                     stub ``cr_rdata_i``
   ``scalar_random`` 4,000 cycles of latency-honoring bundles from four threads with twin steering, random
                     guards, kills, lane and V2 writes
   ``agu_forms``     offset addressing of every load and store form, AMOV, MMOV, AADDI, AADD, steering,
                     accesses across the edges of the protection regions
   ``agu_modes``     circular wrap in both directions with random buffers, length 0, linear and
                     bit-reversed steps of every post-update form
   ``agu_fft``       bit-reversed order for a 16-point and a 64-point FFT against the reversed index
   ``agu_bypass``    post-update and AADDI consumers one and two bundles later
   ``agu_kill``      kill in RD, EX1 and EX2 and one cycle after EX2, with requests of another thread
   ``agu_random``    4,000 cycles of mixed M operations from four threads with random guards and kills
   ================= ========================================================================================

Limits of these tests:

* The no-stall part of DR-3 belongs to the scheduler and the scoreboard and
  needs a top-level test. These unit tests check the bypass only.
* ``agu_random`` uses the linear and bit-reversed modes only, because random
  registers break the precondition of the circular mode. ``agu_modes`` covers
  the circular mode, including back-to-back steps.
* Every AGU test gives each thread random protection regions (a read-write
  region, a read-only region above it and six random small ones) and checks
  ``mfault_o`` of every request against the fault rules. The random
  addresses seldom fall exactly on a region's edge, so ``agu_forms`` also
  loads and stores every size from four bytes below to two bytes above the
  base and the end of the first two regions of each thread. Three faults
  planted in a copy of the earlier check were each caught: the limit taken
  as excluded and the base taken as excluded (``agu_forms``), and the write
  permission ignored (``agu_random``). The current check is compared in
  every cycle with a plain range check by an assertion, and a fault planted
  in a copy of it (the wrap ignored at the limit) failed ``agu_forms`` and
  ``agu_random``.
* The testbenches were run in the project's simulator only. A Verilator
  build of ``tb_scalar`` did not finish within 400 seconds and was stopped,
  so the tests have not run under Verilator and the line and branch coverage
  of these units is not measured yet.
* The timing of both units is recorded with their unit runs in
  ``syn/units/README.rst``.
