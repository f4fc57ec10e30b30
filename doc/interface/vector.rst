Vector units
============

Three units carry the vector datapath. ``gj_vrf`` holds the vector registers
and serves every slot's vector operands. ``gj_vmac`` runs V0 and V1 (physical
slots 0 and 1) and holds the accumulators. ``gj_valu`` runs V2 (physical slot
2) with the lane shuffle, the reductions and the Gold code generator. All
three take the configuration struct ``Cfg``, so a build has
``Cfg.vec_bits / 16`` lanes (32 in the large build, 16 in the small one) and
``Cfg.threads`` copies of every register.

Timing
------

An operation issued in cycle p is in RD in p+1 and in EX1 in p+2. Its results
appear on the write ports below in the cycle shown, and they are written at
the end of that cycle.

.. table:: Result cycles of an operation issued in cycle p

   =========================================== ========================= ======
   Operation                                   Port                      Cycle
   =========================================== ========================= ======
   V2 latency 1, including GGEN                ``alu_wb[0]``             p+3
   VSHUF, VROT                                 ``alu_wb[1]``             p+4
   VRMAX, VRARGMAX, VEXT                       ``v2_swb``                p+4
   VRD on V0 or V1                             ``mac_wb[slot]``          p+5
   MAC into an accumulator                     internal                  p+4
   GGEN update of the Gold state               internal                  p+3
   GINIT, GJMP update of the Gold state        internal                  p+6
   Sticky saturation set by VRD                ``sat[t]``                p+5
   =========================================== ========================= ======

``alu_wb[0]`` is gated by ``kill`` of its thread in its own cycle, because
that cycle is the commit point. The other ports carry only committed work.
``kill[t]`` drops thread t's operations in RD, EX1 and EX2, so a killed MAC,
VRD or Gold jump never reaches EX3. An operation whose guard is false, or
whose operation code the unit does not define, does nothing.

Vector register file
--------------------

Each thread has 16 registers of ``Cfg.vec_bits`` bits, built from flip-flops
with one enable per register. Read ports exist only where an operation can
read a vector:

.. table:: Read ports of ``gj_vrf``

   ======= =============================== ==========================
   Slot    ``ex1_va[slot]``                ``ex1_vb[slot]``
   ======= =============================== ==========================
   V0, V1  source A                        source B
   V2      source A                        source B
   M0, M1  store data                      tied to zero
   S0, S1, tied to zero                    tied to zero
   C
   ======= =============================== ==========================

An assertion fails when ``va_en`` or ``vb_en`` is set on a slot without the
port. A port reads the file in RD, with write-through from every write port
valid in that cycle, registers the value and then replaces it in EX1 with the
data of any write port valid in the EX1 cycle for the same thread and
register. A consumer issued L cycles after a producer of latency L takes the
EX1 bypass, and one issued L+1 cycles after it takes the write-through.

.. table:: Write ports of ``gj_vrf``, in commit-trace order

   ===== ====================== ===============================================
   Index Source                 Note
   ===== ====================== ===============================================
   0, 1  ``mac_wb[0]``, ``[1]`` VRD of V0 and V1
   2     ``alu_wb[0]``          V2 latency 1
   3     ``alu_wb[1]``          VSHUF, VROT
   4-7   ``lane[0]`` to ``[3]`` only when ``vector`` is set, register ``idx[3:0]``
   ===== ====================== ===============================================

The commit trace is read at ``u_vrf.trace_vwb`` and ``u_vrf.trace_vdata`` with
these eight entries. The scoreboard must keep two ports from writing one
register in the same cycle, and an assertion checks it.

The write-through and the EX1 bypass take the two V2 ports from
``alu_bypass`` (``wb_bypass_o`` of ``gj_valu``), which carries ``alu_wb[0]``
before the commit decision and ``alu_wb[1]`` as it is. Because a kill of a
thread also drops its operations in RD and EX1, a killed latency-1 result only
ever reaches readers that are dropped in the same cycle. The late ``kill``
therefore gates only the register write enables. The register write takes its
data with the same early selects, and a latency-1 V2 write has the lowest
priority, so a killed one never replaces a committed write of the same cycle.

The EX1 bypass is decided one cycle early. In RD every read port compares its
thread and register with the writes that the eight ports will carry in the
next cycle and registers one select bit per port. In EX1 the port then only
selects, as an AND-OR, either its registered read or the data of the selected
write port. Only one port can match a live reader, because two writes of one
register meet only when the kill of their thread drops one of them, and that
kill drops the reader too. The writes of the next cycle come from registers in
their units:

.. table:: Writes of the next cycle

   ================= ================================== ============================================
   Write port        Announced on                       Valid bit one cycle ahead
   ================= ================================== ============================================
   ``mac_wb[s]``     ``mac_wb_next[s]`` (``gj_vmac``)   a VRD of slot s in EX3
   ``alu_wb[0]``     ``alu_wb_next[0]`` (``gj_valu``)   a latency-1 operation in EX1 whose guard is
                                                        true, before the kill
   ``alu_wb[1]``     ``alu_wb_next[1]`` (``gj_valu``)   a VSHUF or VROT in EX2, before the kill
   ``lane[k]``       ``lane_next[k]`` (load-store unit) ``lane_next[k]`` with ``vector`` set
   ================= ================================== ============================================

Each announcement must equal its write port in the next cycle. Only a V2 write
that the kill of its thread drops in between may differ, because its reader is
dropped with it. Assertions compare every registered select with a match of
the write ports in the EX1 cycle. The guard of ``alu_wb_next[0]`` arrives late
in the cycle, and it only reaches the select registers.

The scalar result of V2 (``swb_o``) is announced one cycle ahead on
``swb_next_o``, with its thread, register and valid bit before the commit
decision of the cycle, so the scalar unit can decode its bypass select in RD.

The debug port (``dbg_thread_i``, ``dbg_index_i``, ``dbg_word_i``,
``dbg_we_i``, ``dbg_wdata_i``) writes one 32-bit word of one register at the
end of the cycle, and ``dbg_rdata_o`` holds the selected word one cycle
after the request. It is used only for a halted thread, so it is left out of
the bypass and the commit trace.

Vector MAC
----------

Each MAC slot has one multiplier per lane, so 32 in the large build. A real
operation uses multiplier i for lane i. A complex operation on half h feeds
output lane m of the half from multipliers 2m and 2m+1, which form
``ar*br`` and ``ai*bi`` for a real lane and ``ar*bi`` and ``ai*br`` for an
imaginary lane. Both products are added or subtracted in EX2, and the EX3
adder adds that sum to the accumulator or to zero. VAMOV multiplies by 1 and VACLR multiplies zero by
zero, so every V0 and V1 operation takes the same path.

No carry is propagated before EX3. EX1 only routes the operands to the
multipliers and registers them. The scalar operand of VMULS, VMACS and VMSUS
arrives late in EX1 from the scalar unit's bypass, so its broadcast to every
lane ends in these registers rather than in the partial products. In EX2 each
multiplier forms the 16 partial product rows of its 16x16 product and reduces
them to two 32-bit rows. The sign terms of the rows are complemented
(Baugh-Wooley), so both rows are never negative and their sum is the product
plus 2^31 - 2^16. EX2 then selects the two products of each lane, complements
the rows of a subtracted product, and reduces the four rows and one constant
row to two 40-bit rows whose sum modulo 2^40 is the signed result. The constant row removes the offsets and adds the ones that the
complements need, and it depends only on the operation. EX2 also reads the
accumulator. In EX3 a slot adds the accumulator or zero to the two rows
with one carry-propagate add and writes the accumulator at the end of the
cycle. The same sum is also kept in a register of each slot for one cycle.

A MAC issued one cycle later into the same accumulator reads it in EX2
while the older operation's sum is still being formed. The EX2 read
therefore takes the entry as it stands, and compares the operation's thread
and accumulator with the EX3 writes of both slots, lane by lane. The result
is registered as a one-hot choice per lane of the entry read, the kept sum
of slot 0 or the kept sum of slot 1 (slot 0 first, as it wins the write),
and none at all for a MAC that does not accumulate. EX3 applies the choice
with one AND-OR gate ahead of its adder, so the sum never passes a bypass
select before a register. Two operations of one bundle read the
accumulator before either writes it.

VRD reads the accumulator in EX2 in the same way and uses it in EX3. The value is shifted right arithmetically by
``imm[5:0]`` and bit ``imm - 1`` of the accumulator is added as the rounding
increment, which equals adding one half LSB before the shift. The result is
saturated to 16 bits and registered for the write port. The saturation is
decided from the shifted value's upper bits and the rounding bit, so that only
the 16-bit result waits for the rounding add. Decode faults a VRD whose
shift is above 39, so larger counts never reach the unit.

The sticky saturation flag of thread t (``sat[t]``, STATUS bit 0) is
asserted from the cycle in which a VRD with a saturated lane is on its write
port (p+5), and its register is set at the end of that cycle. An MFCR of
STATUS issued three cycles after the VRD reads it in its EX1 cycle, p+5, as
the latency rule requires. An MTCR to STATUS (``crw`` with ``crn = 0x00``) loads bit 0 of
its data into the flag, so writing 0 clears it and writing 1 sets it. The
broadcast comes one cycle after the MTCR commits, so a VRD issued one cycle
before the MTCR sets the flag in the same cycle, and the MTCR wins because it
is younger. A saturating VRD in the same bundle as an MTCR to STATUS sets the
flag after the MTCR. Accumulators are not reset, so software clears them with
VACLR before use.

The accumulator debug port takes the same request as the vector register
file's, with ``dbg_acc_we_i`` as its write enable. Word 2l is bits 31:0 of
lane l and word 2l+1 is bits 39:32 of it, and a write changes only that part
of the lane. ``dbg_rdata_o`` holds the selected word one cycle after the
request. A debug write of STATUS or of the Gold registers arrives on
``crw_i`` like an MTCR.

Vector ALU and permute
----------------------

Latency-1 operations are computed in EX1 and held in the ``alu_wb[0]``
register during EX2. Latency-2 operations use both EX1 and EX2. The shuffle
network computes one source lane index per output lane in EX1 (the low bits
of ``Vb[i]`` for VSHUF, ``i + imm8`` for VROT, ``imm8`` for VEXT) and selects
the lanes in EX2. The maximum is taken of each pair of lanes in EX1, and EX2
compares the pair winners with each other in one level. A lane replaces the
running maximum only when it is strictly greater, so VRARGMAX returns the
lowest lane that holds the maximum.

Gold code generator
-------------------

Each thread has its own state, x1 and x2 of 31 bits each, in which bit i of a
register holds x(n+i). The state is not reset. You read it as
``gold[t] = {x2, x1}`` and write it with MTCR to GOLDX1 (0x14) or GOLDX2
(0x15).

GGEN reads the state in EX1, produces 64 sequence bits and the state advanced
by 64 steps in the same cycle, and writes the state at the end of EX2 unless
the thread is killed. GINIT and GJMP go through a four-stage jump pipeline
from EX1 to EX4. Stage k applies bits 5k to 5k+4 of the jump count, each set
bit j by one multiplication with the matrix that advances a register by
2\ :sup:`j` steps. GINIT starts from x1 = 1 and x2 = ``Ra[30:0]`` with a
count of 1600, and GJMP starts from the current state with a count of
``Ra[19:0]``. The result is written at the end of cycle p+6.

A Gold operation reads the state with a bypass from the thread's pending GGEN
update and from the jump result in its last cycle, so GGEN back to back and a
jump four cycles after its producer both see the new state. At most one of
the GGEN update and the jump result may land for a thread in one cycle, and an
assertion checks it. An MTCR write wins over both.

``gold[t]`` carries the same bypass, so it shows the GGEN update and the jump
result in the cycle in which they land. MFCR of GOLDX1 or GOLDX2 reads
``gold`` in EX1 and therefore sees a GGEN one bundle older, or a GINIT or
GJMP four bundles older, without a stall. Note that ``gold[t]`` does not
wait for ``kill``, to keep the late kill off the MFCR read path. In a cycle in
which thread t is killed it can show a GGEN update that is then dropped, and
it shows the written state again from the next cycle.

The matrices are generated constants in ``rtl/valu/gj_gold_pkg.sv``. You
regenerate them with ``python3 rtl/valu/gen_gold_tables.py`` from the
repository root.

Rules for the scoreboard and control
------------------------------------

These units keep no interlocks of their own. The following orderings come
from the timing above and must be enforced upstream:

* MTCR to GOLDX1 or GOLDX2 is broadcast one cycle after its commit, at p+4.
  A GINIT or GJMP issued one cycle before the MTCR lands at p+5 and would
  overwrite the MTCR value, so the MTCR must count as a write of the Gold
  state.

Verification
------------

The unit testbench ``dv/unit/vector/tb_vector.sv`` connects the three units as
the top does. It issues operations on V0, V1, V2, M0 and M1 and load-lane
writes from a schedule that honors the declared latencies, and it gives the
lane tags one cycle ahead on ``lane_next`` as the load-store unit does. It
compares every write port, its cycle, the M-slot operands in EX1, the sticky
flags and ``gold`` in the landing cycle of every Gold operation with a
reference written from the instruction set. The reference steps the Gold state by the
recurrences of the instruction set. Gold words come from
py3gpp, through ``dv/unit/vector/gold_ref.py``, which the testbench runs at
start-up and which writes its files into ``build/``. The directed parts cover
both bypass distances for latencies 1 to 4, back-to-back MACs into one
accumulator, VRD at shifts 0 to 39, sticky saturation and its clear, ties in
VRARGMAX, GINIT for several c_init values, GGEN in a row, GJMP by random
counts (one of them above 2\ :sup:`19`), killed and guarded-off Gold
operations, and a state restore through MTCR. A random part then
mixes every V0, V1 and V2 operation except the Gold ones with guards, kills,
STATUS writes and lane writes.

.. table:: Tests in ``dv/tests/vector.list``

   ==================== ======= ====== ====================================
   Test                 Build   Seed   Random cycles
   ==================== ======= ====== ====================================
   vector_large         large   1      4000
   vector_large_seed2   large   2      8000
   vector_small         small   3      4000
   ==================== ======= ====== ====================================

Every test must end with ``TEST PASSED``. The testbench also fails when a
required case (EX1 bypass, write-through, back-to-back accumulation,
saturation, argmax ties, kill or guard) was never exercised.

The testbench does not cover VSPLAT, VRMAX or VEXT in directed form, only in
the random part, and it does not issue an operation in the same bundle as the
producer of one of its sources. Each of the three units has a synthesis
target of its own (``make -f syn/units/units.mk UNIT=vrf``, ``vmac`` or
``valu``).
