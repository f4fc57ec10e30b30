Host port
=========

The host port (``gj_host``) is a 64-bit AXI4 subordinate through which the
host loads and reads back the program memory and the data memory. A write
burst and a read burst are handled at the same time. Each beat becomes one
access to the memory that its address falls in, so a burst into the data
memory runs at one beat per cycle while the bank arbiter grants the host. The
program memory has no write mask, so a partial packet write is a read, a
merge and a write back.

Ports
-----

.. table:: Ports of ``gj_host``

   ================== ====== ========================= ======================================================
   Port               Dir    Type                      Use
   ================== ====== ========================= ======================================================
   ``clk_i``          in     ``logic``                 clock
   ``rst_ni``         in     ``logic``                 active-low reset, asynchronous assertion
   ``axi_req_i``      in     ``gj_host_req_t``         AXI4 requests from the host
   ``axi_rsp_o``      out    ``gj_host_rsp_t``         AXI4 responses to the host
   ``pm_req_o``       out    ``gj_pm_req_t``           program memory access to one 256-bit packet
   ``pm_wdata_o``     out    ``logic [256]``           whole packet to write
   ``pm_gnt_i``       in     ``logic``                 the access is granted in this cycle
   ``pm_rdata_i``     in     ``logic [256]``           read data, two cycles after a read grant
   ``bank_req_o``     out    ``gj_bank_req_t``         data memory access to one line
   ``bank_mask_o``    out    ``logic [line bytes]``    byte mask of a line write
   ``bank_wdata_o``   out    ``logic [line bits]``     line write data
   ``bank_gnt_i``     in     ``logic``                 the access is performed in this cycle
   ``bank_rvalid_i``  in     ``logic``                 read data, two cycles after the grant
   ``bank_rdata_i``   in     ``logic [line bits]``     line read data
   ================== ====== ========================= ======================================================

Both memory requests stay unchanged until they are granted.

The AXI inputs arrive late in the cycle, so the AW, W and AR channels each
enter a two-entry register slice at the port, and the port decodes only what
the slices hold. A slice keeps one transfer per cycle, and its ready leaves a
register. The W channel passes two slices in a row, so up to four write
beats wait ahead of their burst. The slices add one cycle of latency: the
first beat of a burst reaches its memory two cycles after its address
handshake, one cycle later than a port without them would.

Address map
-----------

.. table:: Host address map

   ========================= ========================= =====================================
   Start                     End                       Target
   ========================= ========================= =====================================
   ``0x0000_0000``           ``0x0000_FFFF``           program memory, 2048 packets of 32 bytes
   ``0x0010_0000``           ``0x0013_FFFF``           data memory, large build (256 KiB)
   ``0x0010_0000``           ``0x0011_FFFF``           data memory, small build (128 KiB)
   any other address                                   none, DECERR
   ========================= ========================= =====================================

Byte ``a`` of the program memory window is byte ``a mod 32`` of packet
``a / 32``, and byte ``a`` of the data memory window is byte ``a`` of the
data memory, with line ``n`` holding bytes ``n * L`` to ``n * L + L - 1`` for
a line of ``L`` bytes (64 or 32).

Transfers
---------

The port takes INCR, WRAP and FIXED bursts of any length the AXI4 protocol
allows, with transfer sizes of 1, 2, 4 and 8 bytes. A write beat changes
exactly the bytes whose WSTRB bit is set and that lie inside the beat's own
byte lanes. A read beat returns the whole aligned 64-bit word that holds its
address, so the bytes outside its lanes are valid memory data as well.

Every beat of a burst is decoded on its own. A read beat outside both windows
returns DECERR with zero data. A write burst with any beat outside both windows
takes all its beats, writes none of the unmapped ones and answers DECERR.
Because both windows start and end on 4 KiB boundaries, a legal burst is never
split between a window and unmapped space.

The write response is sent after the last beat has been performed in its
memory. One write burst and one read burst are active at a time, and up to
two further addresses of each direction wait in their slices. A waiting
burst starts in the cycle after the last beat of the previous one has been
issued. The write side holds its last beat until the previous write response
has been taken.

When both sides want the same memory in one cycle, they take turns. A data
memory beat takes one bank cycle. A read of the program memory takes one
packet cycle. A write into a packet other than the one last written first
reads that packet. The port keeps a copy of the last packet it wrote, so
further writes into it are merged into the copy and written back at once,
one packet cycle per beat. Two writes in a row into one packet therefore
both remain, whatever their sizes and strobes.

Ordering
--------

The port orders nothing beyond the AXI4 rules. Reads and writes are
independent, so a read that you issue before a write's response has arrived
may return the old or the new bytes. A read issued after the write response
returns the new bytes.

A host write to a data memory line and a thread or DMA access to the same
line meet in the bank arbiter, and their order is free. Each host beat is
one masked line write, so an access sees either all of a beat's bytes or none
of them, but a burst is not atomic. A host write to the program memory while
a thread fetches from it may give the thread the old packet or the new one.
Halt the thread before you change its code.

Reset
-----

While the port is in reset, and in the first cycle after its reset ends,
AWREADY, WREADY and ARREADY are low, and BVALID, RVALID and both memory
requests are low. Reset empties the slices. A burst cut by reset gets no
response, and the beats already written remain. An address presented in the
first cycle after reset is taken in the next cycle. The copy of the last
written program memory packet is dropped by reset.

Throughput
----------

.. table:: Beat rate with every memory access granted, measured by the ``host_rate`` test of ``make test``

   ======================================== ===============
   Burst (16 beats of 8 bytes, INCR)        Cycles
   ======================================== ===============
   data memory write                        16
   data memory read                         16
   program memory read                      16
   program memory write                     25
   ======================================== ===============

A program memory write burst loses up to three cycles at each new packet for
the read of that packet, because the read data arrives two cycles after the
grant. The cycles count W beats, from the first beat taken to the last.
