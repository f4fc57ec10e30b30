Instruction set
===============

Gwangju-DSP runs bundles of one to eight 32-bit operations. Each operation
names the slot that executes it, and a bundle ends at the first operation
whose stop bit is set. Every thread has its own registers and runs as if each
bundle completed before the next one started. All operations of a bundle read
their sources before any of them writes.

Bundles and fetch packets
-------------------------

Program memory holds 64 KiB as 2048 fetch packets of 256 bits. A packet
holds eight operation words, word 0 in bits 31:0. Bundles are packed back to
back and may cross a packet boundary. The program counter (PC) is the byte
address of a bundle's first word, so it is always a multiple of 4 and 16 bits
wide. The address of the next bundle in sequence is the PC plus four times
the number of operations.

A bundle must satisfy these rules, or it raises the illegal-operation fault
when it reaches its commit point:

* it names each slot at most once,
* no two of its operations write the same register (predicates, scalar,
  vector, address, modifier and accumulator registers each count, and a
  post-update writes its address register),
* every operation is defined, and every register field of it is in range
  (vector register fields below 16, accumulator, address and modifier fields
  below 8, predicate destinations below 8),
* predicate source fields (``a`` of PAND to PNOT, ``b`` of PAND to PANDN)
  are below 8, and VRD's shift is 39 or less,
* it holds no more than eight operations. A ninth word without an earlier
  stop bit makes the bundle illegal.

Operation word
--------------

.. table:: Operation fields

   ======== ======= ===========================================================
   Bits     Field   Meaning
   ======== ======= ===========================================================
   31       stop    1 on the last operation of a bundle
   30:28    slot    0 V0, 1 V1, 2 V2, 3 M0, 4 M1, 5 S0, 6 S1, 7 C
   27       gneg    invert the guard predicate
   26:24    gpred   guard predicate P0 to P7
   23:18    opc     operation code of the slot class
   17:13    d       destination (or store source)
   12:8     a       first source
   7:3      b       second source
   2:0      c       extra field
   ======== ======= ===========================================================

The formats below reuse the low bits for immediates.

.. table:: Formats

   ====== ============================================================
   Format Fields
   ====== ============================================================
   R      d, a, b, c
   I      d, a, imm8 = bits 7:0 (signed unless stated)
   L      d, imm13 = bits 12:0 (signed unless stated)
   B      imm18 = bits 17:0 (signed)
   ====== ============================================================

Guard predicate
---------------

Every operation carries a guard. The operation takes effect when
``P[gpred] XOR gneg`` is 1. P0 always reads as 1, so ``gpred = 0, gneg = 0``
means always. An operation whose guard is false writes nothing, raises no
fault and, if it is a branch, is not taken. A guarded-off memory operation
makes no access. The guard is read like any other source, so a compare of
latency 1 can guard the next bundle.

Declared latencies
------------------

Latencies count the thread's own bundles. An operation of latency L issued in
bundle n writes its result so that bundle n+L and later read the new value.

.. table:: Latency classes

   ========================================================= =======
   Operations                                                Latency
   ========================================================= =======
   scalar ALU, compares, predicate logic, MFCR, BRL link,      1
   address and modifier updates, vector ALU, VSPLAT, GGEN
   MUL, MULH, VSHUF, VROT, VRMAX, VRARGMAX, VEXT               2
   every V0 and V1 operation, including VRD                    3
   loads (vector and scalar), GINIT, GJMP                      4
   ========================================================= =======

A schedule honors the latencies when no bundle reads or writes a register
within the L-1 bundles that follow an operation of latency L writing it.
Such code running alone without bank conflicts never stalls. Code that breaks
the rule still gives the sequential result, because the hardware interlocks
it. The only exception to "reads" is the accumulator of a MAC: back-to-back
MAC operations into one accumulator honor the rule, because the accumulator is
read at the end of the pipeline.

Scalar slots S0 and S1
----------------------

S0 and S1 are identical. Registers R0 to R31 are 32 bits and R0 is an
ordinary register. Shifts use the low 5 bits of the amount.

.. table:: S0 and S1 operations

   ====== ======== ====== ======================================== ===
   opc    Mnemonic Format Operation                                Lat
   ====== ======== ====== ======================================== ===
   0x00   NOP      R      nothing                                  1
   0x01   ADD      R      Rd = Ra + Rb                             1
   0x02   SUB      R      Rd = Ra - Rb                             1
   0x03   AND      R      Rd = Ra & Rb                             1
   0x04   OR       R      Rd = Ra | Rb                             1
   0x05   XOR      R      Rd = Ra ^ Rb                             1
   0x06   SHL      R      Rd = Ra << Rb[4:0]                       1
   0x07   SHR      R      Rd = Ra >> Rb[4:0], logical              1
   0x08   SRA      R      Rd = Ra >>> Rb[4:0], arithmetic          1
   0x09   MIN      R      Rd = signed minimum of Ra, Rb            1
   0x0a   MAX      R      Rd = signed maximum of Ra, Rb            1
   0x0c   MUL      R      Rd = low 32 bits of Ra * Rb              2
   0x0d   MULH     R      Rd = high 32 bits of signed Ra * Rb      2
   0x10   ADDI     I      Rd = Ra + imm8                           1
   0x11   ANDI     I      Rd = Ra & imm8                           1
   0x12   ORI      I      Rd = Ra | imm8                           1
   0x13   XORI     I      Rd = Ra ^ imm8                           1
   0x14   SHLI     I      Rd = Ra << imm8[4:0]                     1
   0x15   SHRI     I      Rd = Ra >> imm8[4:0], logical            1
   0x16   SRAI     I      Rd = Ra >>> imm8[4:0], arithmetic        1
   0x18   MOVI     L      Rd = imm13                               1
   0x19   MOVSH    L      Rd = (Rd << 13) | imm13[12:0]            1
   0x20   CMPEQ    R      Pd = (Ra == Rb)                          1
   0x21   CMPNE    R      Pd = (Ra != Rb)                          1
   0x22   CMPLT    R      Pd = (Ra < Rb), signed                   1
   0x23   CMPLTU   R      Pd = (Ra < Rb), unsigned                 1
   0x24   CMPLE    R      Pd = (Ra <= Rb), signed                  1
   0x28   CMPEQI   I      Pd = (Ra == imm8)                        1
   0x29   CMPNEI   I      Pd = (Ra != imm8)                        1
   0x2a   CMPLTI   I      Pd = (Ra < imm8), signed                 1
   0x2b   CMPGTI   I      Pd = (Ra > imm8), signed                 1
   ====== ======== ====== ======================================== ===

A compare names its destination predicate in ``d[2:0]`` (bits 15:13), and
``d[4:3]`` (bits 17:16) must be 0. A write to P0 is discarded. Any 32-bit constant takes three
operations in three bundles, MOVI for the top bits then two MOVSH. MOVSH
reads Rd, so it counts as a read for the latency rule.

Control slot C
--------------

.. table:: C operations

   ====== ======== ====== ======================================================== ===
   opc    Mnemonic Format Operation                                                Lat
   ====== ======== ====== ======================================================== ===
   0x00   NOP      R      nothing                                                  1
   0x01   BR       B      PC = PC + 4 * imm18                                      \-
   0x02   BRL      B      R31 = next bundle's PC, PC = PC + 4 * imm18              1
   0x03   JR       R      PC = Ra[15:0]                                            \-
   0x04   LOOP     see    set up loop level d[4:3] with count Ra                   \-
   0x05   LOOPI    see    set up loop level with an immediate count                \-
   0x06   RTI      R      return from interrupt, PC = EPC, interrupts unmasked     \-
   0x07   PAND     R      Pd = Pa & Pb                                             1
   0x08   POR      R      Pd = Pa | Pb                                             1
   0x09   PXOR     R      Pd = Pa ^ Pb                                             1
   0x0a   PANDN    R      Pd = Pa & ~Pb                                            1
   0x0b   PNOT     R      Pd = ~Pa                                                 1
   0x0c   MFCR     I      Rd = CR[imm8 unsigned]                                   1
   0x0d   MTCR     I      CR[imm8 unsigned] = Ra                                   \-
   0x0e   SEMTAKE  I      wait until semaphore imm8[3:0] is free, then take it     \-
   0x0f   SEMGIVE  I      free semaphore imm8[3:0]                                 \-
   0x10   BARRIER  I      wait until every thread in mask imm8[3:0] has arrived    \-
   0x11   EVENT    I      set event cause bit imm8[4:0] of this thread             \-
   0x12   WAIT     R      sleep until an enabled interrupt is pending              \-
   0x13   HALT     R      halt this thread, cause "halt operation"                 \-
   ====== ======== ====== ======================================================== ===

The PC of a branch is the PC of the bundle that holds it. BRL and every
operation in the C table without a latency are control operations (the link
write of BRL has latency 1). A thread issues no
bundle after a bundle with a control operation until that bundle has passed
its commit point, whether or not the guard was true.

LOOP and LOOPI
~~~~~~~~~~~~~~

.. table:: Loop set-up fields

   ====== =========== ===================================================
   Bits   LOOP        LOOPI
   ====== =========== ===================================================
   17:16  level 0-2   level 0-2
   15:11  Ra (count)  count bits 7:3
   10:8   end offset  count bits 2:0
   7:0    end offset  end offset, words
   ====== =========== ===================================================

The LOOP end offset is bits 10:0 and the LOOPI end offset bits 7:0. Both are
unsigned counts of words from the set-up bundle's PC to the first word after
the body, the loop's end PC. The body starts at the bundle after the set-up
bundle, and its last bundle is the one whose next sequential PC equals the end
PC. The count is Ra[15:0] or the 8-bit immediate. A count of 0 skips the body
and continues at the end PC. Level 3 is illegal.

When the last bundle of the body of the innermost active level completes
without a taken branch, the count is decremented and, if it is still above
zero, the next bundle is the start of the body. Otherwise the level becomes
inactive and execution continues at the end PC. A taken branch in the last
bundle of a body leaves the level's count unchanged. Levels nest by number:
level 1 must lie inside level 0 and level 2 inside level 1, and nested bodies
must end on different bundles. Bodies of up to 32 bundles of the innermost
active level run from the loop buffer, at no cost in bundles.

Vector MAC slots V0 and V1
--------------------------

Vectors are Cfg lanes of signed 16 bits (32 in the large build, 16 in the
small). Accumulators ACC0 to ACC7 hold one 40-bit value per lane. Every
operation of V0 and V1 has latency 3. ``d[2:0]`` names the accumulator, except
for VRD, where ``d`` names a vector register.

.. table:: V0 and V1 operations

   ====== ======== ====== ===============================================================
   opc    Mnemonic Format Operation, per lane i
   ====== ======== ====== ===============================================================
   0x00   NOP      R      nothing
   0x01   VMUL     R      ACCd[i] = Va[i] * Vb[i]
   0x02   VMAC     R      ACCd[i] = ACCd[i] + Va[i] * Vb[i]
   0x03   VMSU     R      ACCd[i] = ACCd[i] - Va[i] * Vb[i]
   0x04   VMULS    R      ACCd[i] = Va[i] * Rb[15:0]
   0x05   VMACS    R      ACCd[i] = ACCd[i] + Va[i] * Rb[15:0]
   0x06   VMSUS    R      ACCd[i] = ACCd[i] - Va[i] * Rb[15:0]
   0x08   VCMUL    R      complex, half c[0]: ACCd = A * B
   0x09   VCMAC    R      complex, half c[0]: ACCd = ACCd + A * B
   0x0a   VCMSU    R      complex, half c[0]: ACCd = ACCd - A * B
   0x0b   VCMACJ   R      complex, half c[0]: ACCd = ACCd + A * conj(B)
   0x0c   VCMULJ   R      complex, half c[0]: ACCd = A * conj(B)
   0x10   VRD      I      Vd[i] = sat16(round(ACCa[i] >>> imm8)), imm8 0 to 39
   0x11   VACLR    R      ACCd[i] = 0
   0x12   VAMOV    R      ACCd[i] = sign-extended Va[i]
   ====== ======== ====== ===============================================================

``Rb[15:0]`` is signed.

Complex operations work on half ``h = c[0]`` of each source, lanes
``h*N/2`` to ``h*N/2 + N/2 - 1`` for N lanes, as N/4 complex elements with the
real part in the even lane and the imaginary part in the odd lane. For element
k with ``ar, ai`` from Va and ``br, bi`` from Vb, the real lane receives
``ar*br - ai*bi`` and the imaginary lane ``ar*bi + ai*br`` (with conj(B),
``ar*br + ai*bi`` and ``ai*br - ar*bi``). Only the named half of ACCd changes.

Accumulation wraps at 40 bits. VRD shifts arithmetically right by imm8, adds
one half LSB before the shift when imm8 is above 0 (round half up), and
saturates to the 16-bit range. A lane that saturates sets the thread's sticky
saturation flag (CR STATUS bit 0), which is cleared only by MTCR. The flag is
written with the readout's latency of 3. MFCR of STATUS reads the flag as left
by the readouts of bundles issued at least three bundles earlier, and
schedules that honor the latencies place it so. When an MTCR of STATUS and a
readout that saturates meet, the flag from the readout is applied after the
MTCR, so it remains set.

Vector ALU and permute slot V2
------------------------------

.. table:: V2 operations

   ====== ========= ====== ================================================================ ===
   opc    Mnemonic  Format Operation, per lane i                                            Lat
   ====== ========= ====== ================================================================ ===
   0x00   NOP       R      nothing                                                          1
   0x01   VADD      R      Vd[i] = Va[i] + Vb[i], wrapping                                  1
   0x02   VSUB      R      Vd[i] = Va[i] - Vb[i], wrapping                                  1
   0x03   VADDS     R      Vd[i] = sat16(Va[i] + Vb[i])                                     1
   0x04   VSUBS     R      Vd[i] = sat16(Va[i] - Vb[i])                                     1
   0x05   VAND      R      bitwise and                                                      1
   0x06   VOR       R      bitwise or                                                       1
   0x07   VXOR      R      bitwise exclusive or                                             1
   0x08   VMIN      R      signed minimum                                                   1
   0x09   VMAX      R      signed maximum                                                   1
   0x0a   VSHLI     I      Vd[i] = Va[i] << imm8[3:0]                                       1
   0x0b   VSRAI     I      Vd[i] = Va[i] >>> imm8[3:0]                                      1
   0x0c   VSRLI     I      Vd[i] = Va[i] >> imm8[3:0]                                       1
   0x0d   VCMPGT    R      Vd[i] = 0xffff if Va[i] > Vb[i] (signed), else 0                 1
   0x0e   VCMPEQ    R      Vd[i] = 0xffff if Va[i] == Vb[i], else 0                         1
   0x0f   VSPLAT    R      Vd[i] = Ra[15:0]                                                 1
   0x10   VSWAP     R      Vd[2k] = Va[2k+1], Vd[2k+1] = Va[2k]                             1
   0x11   VCONJ     R      Vd[2k] = Va[2k], Vd[2k+1] = sat16(-Va[2k+1])                     1
   0x12   VSFLIP    R      Vd[i] = sat16(-Va[i]) if bit i of Vb is 1, else Va[i]            1
   0x18   VSHUF     R      Vd[i] = Va[Vb[i] mod N]                                          2
   0x19   VROT      I      Vd[i] = Va[(i + imm8) mod N]                                     2
   0x1a   VRMAX     R      Rd = signed maximum over the lanes of Va, sign-extended          2
   0x1b   VRARGMAX  R      Rd = lowest lane index holding that maximum                      2
   0x1c   VEXT      I      Rd = Va[imm8 mod N], sign-extended                               2
   0x20   GGEN      R      Vd bits 63:0 = next 64 Gold bits, other bits 0                   1
   0x21   GINIT     R      Gold state = initial state for c_init = Ra[30:0]                 4
   0x22   GJMP      R      Gold state advances by Ra[19:0] sequence bits                    4
   ====== ========= ====== ================================================================ ===

"Bit i of Vb" counts from bit 0 of lane 0, so the 32 lanes of the large build
use Vb bits 31:0, which GGEN fills. In VSHUF the index is the low bits of
Vb[i] (5 in the large build, 4 in the small).

Gold code generator
~~~~~~~~~~~~~~~~~~~

Each thread has its own Gold state, two 31-bit registers x1 and x2 that
together count as one register for the latency rule. The generator follows
the NR pseudo-random sequence of length-31 Gold codes:
``x1(n+31) = x1(n+3) + x1(n)``, ``x2(n+31) = x2(n+3) + x2(n+2) + x2(n+1) + x2(n)``
and ``c(n) = x1(n+1600) + x2(n+1600)``, all modulo 2. GINIT loads
``x1 = 1`` and ``x2 = c_init`` and advances both by 1600 steps, so the next
GGEN yields c(0) to c(63), c(0) in bit 0. GGEN advances by 64. GJMP advances
by Ra[19:0] steps. The state is readable and writable as CR GOLDX1 and
GOLDX2, which handlers and debug use to save and restore it.

Load-store slots M0 and M1
--------------------------

Each thread has address registers A0 to A7 and modifier registers M0 to M7.
A modifier holds a signed byte increment in bits 15:0 and a circular buffer
length in bits 31:16, counted in 4-byte words. ``a[2:0]`` names the address
register of an access and its paired modifier.

.. table:: M0 and M1 operations

   ====== ======== ====== ==================================================== ===
   opc    Mnemonic Format Operation                                            Lat
   ====== ======== ====== ==================================================== ===
   0x00   NOP      R      nothing                                              1
   0x01   LDV      I      Vd = vector at Aa + 2 * imm8                         4
   0x02   STV      I      vector at Aa + 2 * imm8 = Vd                         \-
   0x03   LDVP     R      Vd = vector at Aa, then Aa updated by mode c[1:0]    4
   0x04   STVP     R      vector at Aa = Vd, then Aa updated by mode c[1:0]    \-
   0x08   LDW      I      Rd = word at Aa + 4 * imm8                           4
   0x09   LDH      I      Rd = sign-extended half at Aa + 2 * imm8             4
   0x0a   LDHU     I      Rd = zero-extended half at Aa + 2 * imm8             4
   0x0b   LDB      I      Rd = sign-extended byte at Aa + imm8                 4
   0x0c   LDBU     I      Rd = zero-extended byte at Aa + imm8                 4
   0x0d   STW      I      word at Aa + 4 * imm8 = Rd                           \-
   0x0e   STH      I      half at Aa + 2 * imm8 = Rd[15:0]                     \-
   0x0f   STB      I      byte at Aa + imm8 = Rd[7:0]                          \-
   0x10   LDWP     R      as LDW at Aa, then post-update                       4
   0x11   LDHP     R      as LDH at Aa, then post-update                       4
   0x12   LDHUP    R      as LDHU at Aa, then post-update                      4
   0x13   LDBP     R      as LDB at Aa, then post-update                       4
   0x14   LDBUP    R      as LDBU at Aa, then post-update                      4
   0x15   STWP     R      as STW at Aa, then post-update                       \-
   0x16   STHP     R      as STH at Aa, then post-update                       \-
   0x17   STBP     R      as STB at Aa, then post-update                       \-
   0x18   AMOV     R      Ad = Ra                                              1
   0x19   MMOV     R      Md = Ra                                              1
   0x1a   AADDI    I      Ad = Aa + imm8                                       1
   0x1b   AADD     R      Ad = Aa + Rb                                         1
   ====== ======== ====== ==================================================== ===

The post-update of an address register has latency 1. The address of a
post-update access is the register's old value.

.. table:: Post-update modes, with increment I = Ma[15:0] and length L = 4 * Ma[31:16]

   ===== ============ ===============================================================
   c     Mode         New Aa
   ===== ============ ===============================================================
   0     linear       Aa + I
   1     circular     base B + ((Aa - B + I) wrapped into 0 to L-1)
   2     bit-reversed low 18 bits advanced with reverse carry, ``rev(rev(Aa) + rev(I))``
   3     \-           illegal
   ===== ============ ===============================================================

A circular buffer must start at an address aligned to the smallest power of
two P not below L, and B is Aa with its low log2(P) bits cleared. The
increment must satisfy -L < I < L. The reverse-carry add works on bits 17:0
and leaves bits 31:18 unchanged.

Data addresses are byte addresses. They are taken modulo the data memory
size, so an access that runs over the top wraps to address 0. An access is
permitted only when every byte of it, at its wrapped address, lies in an
enabled protection region of the thread that grants read (for a load) or write
(for a store). Regions cover whole lines of 64 bytes (32 in the small build)
and an access touches at most two lines, so checking the first and the last
byte is exact. A vector
access must be 2-byte aligned and reads or writes a whole vector, which spans
two lines when it is not line-aligned. Scalar accesses must be naturally
aligned. A misaligned access raises the misaligned fault. Byte order is little
endian, lane 0 at the lowest address.

Control registers
-----------------

MFCR and MTCR reach these registers of the executing thread. An undefined
number reads 0 and ignores writes.

.. table:: Control registers

   ============= ========= ===================================================================
   Number        Name      Contents
   ============= ========= ===================================================================
   0x00          STATUS    bit 0 sticky saturation, bit 1 interrupts enabled
   0x01          EPC       return PC saved when an interrupt is taken
   0x02          CAUSE     number of the interrupt taken
   0x03          IMASK     per-line interrupt enables of the thread
   0x04          THREADID  thread number, read only
   0x05          CYCLE     low 32 bits of the cycle counter, read only
   0x08 + 3l     LSl       loop level l start PC
   0x09 + 3l     LEl       loop level l end PC (first word after the body)
   0x0a + 3l     LCl       loop level l remaining count, 0 when the level is inactive
   0x14          GOLDX1    Gold register x1
   0x15          GOLDX2    Gold register x2
   0x40 to 0x7f  DMA       DMA channel registers, channel (n - 0x40) / 8, word (n - 0x40) mod 8
   ============= ========= ===================================================================

Writing LCl with a value above zero makes the level active with the start
and end already in LSl and LEl. A handler that uses loops saves and restores
these registers.

Faults
------

A fault stops the faulting bundle at its commit point. Older bundles
complete, the faulting bundle and younger ones write nothing, and the thread
halts with the cause and the bundle's PC in its status registers. Other
threads run on.

.. table:: Fault causes

   ===== =================== =========================================================
   Code  Cause               Raised by
   ===== =================== =========================================================
   1     illegal operation   an illegal bundle
   2     fetch               a bundle that runs past the end of program memory
   3     execute permission  a bundle outside every region of the thread with execute
   4     data permission     an access with a byte outside every region with the right
   5     misaligned          a misaligned access
   ===== =================== =========================================================
