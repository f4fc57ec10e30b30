DMA
===

The DMA engine (``gj_dma``) moves two-dimensional blocks between system memory
and the data memory. It has eight channels, and each holds one descriptor: a
block of rows, each row a run of bytes, with its own stride on each side. You
program a channel through APB or with a thread's MTCR, start it, and get an
event when it has finished. Inbound transfers read system memory over the AXI4
manager port and write the data memory through the inbound bank stream.
Outbound transfers read the data memory through the outbound bank stream and
write system memory. The AXI data width equals the line width of the build
(512 bits in the large build, 256 in the small one).

Ports
-----

.. table:: Ports of ``gj_dma``

   ================ ====== ================================= ======================================================
   Port             Dir    Type                              Use
   ================ ====== ================================= ======================================================
   ``clk_i``        in     ``logic``                         clock
   ``rst_ni``       in     ``logic``                         active-low reset, asynchronous assertion
   ``axi_req_o``    out    ``axi_req_t``                     AXI4 manager requests
   ``axi_rsp_i``    in     ``axi_rsp_t``                     AXI4 manager responses
   ``reg_req_i``    in     ``gj_regbus_req_t``               register access from the APB block, one cycle each
   ``reg_rsp_o``    out    ``gj_regbus_rsp_t``               read data and error, combinational in the same cycle
   ``crw_i``        in     ``gj_crw_t``                      control register write of a thread's MTCR
   ``regions_i``    in     ``gj_region_t [threads][8]``      protection regions of every thread, from the control unit
   ``wr_req_o``     out    ``gj_bank_req_t [8]``             inbound stream, the held line of each bank
   ``wr_mask_o``    out    ``logic [8][line bytes]``         byte mask of each held inbound line
   ``wr_data_o``    out    ``logic [8][line bits]``          data of each held inbound line
   ``wr_oldest_o``  out    ``logic [3]``                     bank of the oldest held inbound line
   ``wr_gnt_i``     in     ``logic [8]``                     at most one bit, the line of that bank is written at the end of this cycle
   ``rd_req_o``     out    ``gj_bank_req_t [8]``             outbound stream, the waiting line read of each bank
   ``rd_oldest_o``  out    ``logic [3]``                     bank of the oldest waiting outbound line
   ``rd_gnt_i``     in     ``logic [8]``                     at most one bit, the line read of that bank is granted in this cycle
   ``rd_valid_i``   in     ``logic``                         read data, two cycles after the grant
   ``rd_data_i``    in     ``logic [line bits]``             line read data
   ``evt_o``        out    ``logic [threads][8]``            one-cycle event of channel ``c`` to thread ``t``
   ``beat_o``       out    ``logic [2]``                     bit 0 for each R beat taken, bit 1 for each W beat
   ================ ====== ================================= ======================================================

``axi_req_t`` and ``axi_rsp_t`` are ``gj_dma_req_large_t`` and
``gj_dma_rsp_large_t`` in the large build and the ``_small_t`` types in the
small one.

Registers
---------

Each channel has eight 32-bit descriptor registers and three read-only error
registers. Descriptor register ``i`` of channel ``c`` is at offset
``0x20 * c + 4 * i`` of the DMA window of the APB map, and a thread writes it
with MTCR to control register ``0x40 + 8 * c + i``. The error registers of
channel ``c`` are at ``0x100 + 0x10 * c`` and are reached only through APB.
Every other offset of the window returns an error, and so does every write to
an error register.

.. table:: Registers of one channel

   ===== ============== ====== =========== ===========================================================
   Index Name           Access Reset       Contents
   ===== ============== ====== =========== ===========================================================
   0     CTRL           RW     0x0000_0F00 control fields, start and abort
   1     STATUS         RO     0           busy and the outcome of the last transfer
   2     SYS_ADDR_LO    RW     0           system byte address, bits 31 to 0
   3     SYS_ADDR_HI    RW     0           system byte address, bits 39 to 32 in bits 7 to 0
   4     LOCAL_ADDR     RW     0           data memory byte address, bits 19 to 0
   5     SIZE           RW     0           row length in bytes (bits 15 to 0), row count (bits 31 to 16)
   6     SYS_STRIDE     RW     0           bytes between the starts of two rows in system memory
   7     LOCAL_STRIDE   RW     0           bytes between the starts of two rows in data memory, bits 19 to 0
   ===== ============== ====== =========== ===========================================================

.. table:: CTRL fields

   ======= ========== ========================================================================
   Bits    Name       Meaning
   ======= ========== ========================================================================
   0       START      write 1 to start the channel, reads 0
   1       ABORT      write 1 to abort a busy channel, ignored on an idle channel, also in a
                      write that sets START, reads 0
   2       DIR        0 inbound (system to data memory), 1 outbound (data memory to system)
   3       EVT_EN     raise the event when the transfer ends
   5:4     EVT_THREAD thread that receives the event
   15:8    MAX_LEN    longest burst in beats, minus one (AXI4 AxLEN), reset value 15
   ======= ========== ========================================================================

.. table:: STATUS bits

   ===== ========== ===========================================================
   Bit   Name       Meaning
   ===== ========== ===========================================================
   0     BUSY       the channel is checking, transferring or draining
   1     DONE       the last transfer completed without error or abort
   2     ERROR      an AXI error response was received or a protection check failed
   3     CFG_ERROR  the descriptor was refused and nothing was transferred
   4     ABORTED    the last transfer was aborted
   ===== ========== ===========================================================

Bits of a register above the listed fields are ignored on write and read as
zero. DONE, ERROR, CFG_ERROR and ABORTED keep their values until the next
start clears them.

.. table:: Error registers of channel ``c``

   ================== ============ ====== ===== ==========================================================
   Offset             Name         Access Reset Contents
   ================== ============ ====== ===== ==========================================================
   0x100 + 0x10 * c   ERR_CAUSE    RO     0     cause of the first error of the transfer, bits 2 to 0
   0x104 + 0x10 * c   ERR_ADDR_LO  RO     0     address of the first error, bits 31 to 0
   0x108 + 0x10 * c   ERR_ADDR_HI  RO     0     address of the first error, bits 39 to 32 in bits 7 to 0
   ================== ============ ====== ===== ==========================================================

.. table:: ERR_CAUSE values

   ===== ======================================== =========================================================
   Value Cause                                    ERR_ADDR holds
   ===== ======================================== =========================================================
   0     no error                                 0
   1     SLVERR on R                              AxADDR of the failing read burst
   2     DECERR on R                              AxADDR of the failing read burst
   3     SLVERR on B                              AxADDR of the failing write burst
   4     DECERR on B                              AxADDR of the failing write burst
   5     protection, outbound local line read     data memory address of the first byte of the failing line
   6     protection, inbound local line write     data memory address of the first byte of the failing line
   ===== ======================================== =========================================================

The first error of a transfer is kept, and later errors of the same transfer
leave both registers unchanged. When two errors of one channel arrive in the
same cycle, the lower cause is kept. Starting the channel clears both
registers to zero, also when the descriptor is then refused. An abort does
not write them.

Writes to a busy channel
~~~~~~~~~~~~~~~~~~~~~~~~

While a channel is busy, its descriptor is frozen. An APB write to registers 2
to 7 is ignored and returns an error. A write to CTRL only acts on ABORT, and
its other bits are ignored without an error. A write to STATUS always returns
an error. An MTCR has no error path, so it is ignored in the same cases.

The DMA registers every MTCR at its boundary, so an MTCR acts on its
channel one cycle after the control unit presents it on ``crw_i``. The busy
check and the rules below apply in that later cycle. An MTCR presented in
the same cycle as an APB write that starts its channel therefore finds the
channel busy and is ignored like any other write to a busy channel.

If an APB write and an MTCR act on one channel in the same cycle, both are
applied, the APB write first. When they write the same register, the MTCR
value remains. When either write sets START, the transfer uses the
descriptor with both writes applied.

Descriptors
-----------

The channel moves ``row count`` rows. Row ``r`` copies ``row length`` bytes
between system address ``SYS_ADDR + r * SYS_STRIDE`` and data memory address
``LOCAL_ADDR + r * LOCAL_STRIDE``. System addresses wrap at 2\ :sup:`40`.
Strides are unsigned, and rows may overlap. On an inbound transfer,
overlapping rows are written in row order, so the later row's bytes remain in
the data memory. On an outbound transfer each write burst has its own AWID,
so the order in which overlapping bytes reach system memory is free.

When you start a channel, it checks the descriptor in the three cycles after
it takes the write that sets START, and refuses it with CFG_ERROR if any of
these holds:

- SYS_ADDR, LOCAL_ADDR, the row length or either stride is not a multiple of 4,
- the row length or the row count is zero,
- ``LOCAL_ADDR + (row count - 1) * LOCAL_STRIDE + row length`` is larger than
  the data memory (256 KiB in the large build, 128 KiB in the small one).

With W the cycle in which ``PREADY`` is asserted for an APB write that sets
START, the channel takes the write in cycle W - 1, STATUS reads BUSY in
cycles W to W + 2, and a refused descriptor reads CFG_ERROR with BUSY low
from cycle W + 3. A refused channel issues no AXI or bank request and raises
its event like any other ending.

Transfers
---------

Each row is cut into INCR bursts of full bus width. A burst ends at the end of
the row, at a 4 KiB boundary of the system address, or after ``MAX_LEN + 1``
beats, whichever comes first. AxADDR is the system byte address of the
burst's first byte. The first beat of a burst may start inside a bus word,
and its WSTRB (outbound) or its unused bytes (inbound) cover only the row. Up
to 16 read bursts and 8 write bursts are in flight over all channels.
Among channels that have a burst ready, the AR and AW channels each take them
in round-robin order. A burst is taken only into an empty address register,
so each direction takes at most one burst every second cycle. A channel
prepares its next burst in the cycle after its last one was taken.

A write burst is taken only when one of the 8 write slots is free, and its
AWID is the number of the lowest free slot (0 to 7). The slot is free again
when its B response arrives, and B responses may arrive in any order. A read
burst's ARID is the channel number, so the read bursts of one channel return
in order. The read side keeps one ID per channel because inbound rows are
written to the data memory in row order and a line that spans two R beats is
merged within its burst.

Inbound data is rotated by 32-bit words into line alignment and written
straight to its line as the R beats arrive, with no reorder buffer. A beat
that straddles two lines is merged with the next beat of the same burst, so a
burst of ``n`` beats takes ``n`` line writes, plus one when the row's local
and system offsets in the line differ. Lines at the row edges are written
with a partial mask. R beats of different channels may interleave.

Outbound data is read ahead of the W channel, rotated the other way and sent
with WSTRB covering the row bytes. A burst reads one line more than it has
beats when the offsets differ.

Bank streams
------------

Each stream holds up to 8 lines at the banks, one for each bank, and asks in
every cycle for the bank of every line it holds. The load-store unit grants
each stream at most one bank per cycle, among the banks that replays and new
accesses leave free, and the stream takes the line of that bank. The line of
bank ``b`` is always held in place ``b`` of its stream, so the bank's write
data and address come straight from the stream's registers.

The inbound stream takes the lines of the rotate stage in R order. A line
enters only when the place of its bank is empty, and a beat that can spill
into the next line waits until both places are empty, so the R channel is
held while they are full. The first line of a burst may also join the line
that the channel's previous burst left in the same place (two bursts of a
row share their boundary line), and its words are then merged into it. Row edges stay partial writes, and the two-beat
merge of a line that spans two R beats happens before the line enters. Two
writes of one line (overlapping rows, or two channels) share one place, so
the later one enters only after the earlier one has been written, and the
later row's bytes remain in the data memory.

The outbound stream gives every line its position in W order when it loads
the line's request, up to 8 positions ahead of the W channel. A line read
waits in the place of its bank, is read in any bank order, and its data is
written to its position two cycles after the grant. The beat assembler takes
the lines in position order, so W beats leave in order. A line skipped by a
protection miss takes a position with no read. When a burst starts in the
line where the channel's previous burst ended and the earlier read of that
line still waits for its bank, the new position joins that read and takes
the same data.

.. table:: Bank grants of one stream

   =========================================== ==================================================
   Case                                        Bank granted
   =========================================== ==================================================
   no forced grant due                         the oldest line's bank if free, else the next free
                                               held bank above it
   a line held and no bank won for 3 cycles    the oldest line's bank, by force, in the 4th cycle
   the oldest line lost 5 cycles running       the oldest line's bank, by force, in the 6th cycle
   =========================================== ==================================================

A forced grant takes the bank from a replay or a new access. A cycle counts
toward the bound of three only while the stream holds a line that still
needs a bank and wins no bank, so a stream with nothing to ask for, or
waiting for a W beat, never builds up a forced grant. The guarantee is
therefore one bank cycle in every four cycles in which the stream holds a
line, and at most five lost cycles for its oldest line. The inbound stream is
arbitrated first. When both streams are forced onto the same bank, the
outbound stream yields for one cycle, so it is granted at least once in five
cycles. The DMA presents the bank of its oldest line from registers, and the
load-store unit takes a forced bank from its registered copy of it.

Each channel counts its lines held in the two streams, from the cycle a line
enters a stream to the cycle it is written (inbound) or sent on W
(outbound).

End of a transfer
-----------------

A transfer ends in one of three ways:

- It completes. Every burst has finished, the last line has entered its
  stream, the channel's count of held lines is zero, and, outbound, the last
  B response has arrived. DONE is set.
- An R or B response is SLVERR or DECERR, or a local line fails the
  protection check (see below). ERROR is set and the channel issues no new
  bursts. After an error response, beats with an error response are not
  written to the data memory, and other beats of the transfer are. The
  channel waits for every burst it has issued to finish.
- ABORT is written. ABORTED is set and the channel stops in the same way as
  after an error.

A stopped channel keeps its held lines. They are written (inbound) or read
and sent on W (outbound) like any other line, and BUSY falls, and the stop is
reported, only when the channel's count of held lines is zero and its last
burst has finished. Because lines are written in any bank order, the count
rather than the last line decides the end, so when the event arrives every
line of the transfer is in the data memory or in system memory.

After an error or an abort, the bursts issued before the channel stopped
have all completed when BUSY falls, and the data they moved is in place. At
most two bursts are issued after the error response, the failing protection
check or the abort write,
because one can sit in the address register and one can be taken in the same
cycle. When the transfer ends, and when a descriptor is refused, the channel
raises ``evt_o[EVT_THREAD][c]`` for one cycle if EVT_EN is set. An
EVT_THREAD at or above the build's thread count raises no event.

Protection
----------

A channel started by a thread's MTCR is checked against that thread's
protection regions. The channel records the thread (``crw_i.thread``) of the
MTCR that set START. A channel started over APB is not checked. When an APB
write and an MTCR set START in the same cycle, the channel is checked against
the MTCR's thread.

Every data memory line that a checked channel reads (outbound) or writes
(inbound) is checked before its bank request. The line is allowed when an
enabled region of the thread with read permission (outbound) or write
permission (inbound) contains every byte of the line, with REGIONr_BASE and
REGIONr_LIMIT as the first and the last byte of the region. The regions are
read from ``regions_i`` when the line is checked, so a change to them applies
to the lines checked after it. The check keeps up with one line per cycle on
each stream and adds no cycle to the transfer.

The first line that fails stops the channel like an error response. ERROR is
set, ERR_CAUSE takes the cause, ERR_ADDR takes the data memory address of
the first byte of the failing line, the channel issues no new bursts, and
the bursts already issued complete on AXI.

- Inbound, the failing line and every later line of the transfer are not
  written to the data memory. Lines that entered the inbound stream before
  the failing line are written.
- Outbound, the failing line and every later line of the transfer are not
  read from the data memory. Every W beat that would carry bytes of such a
  line is sent with all WSTRB bits low, so the bursts already issued finish
  with the right number of beats.

The channel raises its event when BUSY falls, as after any other ending.

Beat strobes
------------

``beat_o`` counts for the AXI busy measurement in the control unit. Bit 0 is
high in every cycle in which an R beat is taken, and bit 1 in every cycle in
which a W beat is taken.

Reset
-----

Reset clears every register to its reset value and drops every burst in
flight and every held line of both streams, so a line held at reset is not
written. RREADY and BREADY stay low while the DMA is in reset and in the
first cycle after its reset ends, and AWVALID, ARVALID, WVALID and both bank
streams' requests are low. A register access in the first cycle after reset
is taken.

A thread's soft reset does not reach the DMA. A channel that the thread
started runs on, its held lines are written or sent, and its event is raised
when it ends.

Throughput
----------

The target is at least 90% of AXI beats busy on 2D transfers, with the
system memory adding 20 to 200 cycles of random latency to each burst, at the
reset burst length of 16 beats. The ``dma_perf`` and ``dma_perf_small`` tests
of ``make test`` measure it on one channel with no AXI backpressure and with
both bank streams granted in every cycle. Each transfer fills the whole data
memory with rows of one burst each, and the busy share is the number of beats
over the cycles from the first beat to the last.

The bursts in flight bound the share. With ``n`` bursts of ``L`` beats in
flight and a mean latency of 110 cycles, at most ``n * L / (L + 110)`` of the
cycles can carry a beat, where ``n`` is 8 for writes and 16 for reads. The
bound is capped at 100%.

.. table:: Busy share of AXI beats with one burst per row, measured by ``make test`` (``dma_perf``, ``dma_perf_small``)

   ============ ======== ======== ========= ======== ======== =========
   Row length   R large  R small  R bound   W large  W small  W bound
   ============ ======== ======== ========= ======== ======== =========
   4 beats      36.4%    36.1%    56.1%     26.4%    26.3%    28.1%
   8 beats      68.2%    66.9%    100.0%    50.0%    50.1%    54.2%
   16 beats     98.2%    100.0%   100.0%    85.7%    84.9%    100.0%
   64 beats     100.0%   100.0%   100.0%    100.0%   100.0%   100.0%
   ============ ======== ======== ========= ======== ======== =========

Rows of 64 beats meet the target in both directions, and so do inbound rows of
16 beats. Outbound rows of 16 beats miss it (85.7% in the large build and
84.9% in the small one), although the bound allows 100%. The bound counts only the memory latency, while a write slot is also
held for the burst's W beats, for the line reads ahead of them and for the B
handshake, and bursts that wait behind a slow response leave the W channel
idle. Rows shorter than 16 beats miss the target in both directions, and
inbound rows of 8 beats stay well below their bound, because the read
bursts of one channel share one ID and return in order. Set MAX_LEN to 63 for
outbound transfers whose rows are 64 beats or longer.

The same tests also measure 4 KiB rows that start 4 bytes past a bus word, so
that every burst is rotated and each row is cut at a 4 KiB boundary, which
leaves a short burst in every row. With 16-beat bursts, R is 96.8% busy and W
72.3% in the large build, and 99.4% and 78.2% in the small one. Two bursts of
a row share their boundary line. Inbound, the first beat of the later burst
joins that line in its place, so the R channel does not wait for the earlier
write, and outbound the later burst shares the earlier read of that line.
The W figure moves by about two points with the random latencies: over three
further seeds of the same case (31 to 33), W averaged 74.3% in the large
build and 77.6% in the small one.

The ``dma_starve`` and ``dma_starve_small`` tests take bank 0 in every cycle
and run an outbound transfer of 64-beat rows against it with no AXI
backpressure. W is then 80.3% busy in both builds, and no line waits more
than 6 cycles for its bank, because the oldest line is given its bank after
five lost cycles.
