=========
Interface
=========

Gwangju-DSP is one synchronous block. You reach it through four bus ports, a
reset, 32 interrupt lines and one event line per thread. The host loads both
memories through the AXI4 subordinate, programs the block through APB4 and
starts threads there. The DMA moves data between system memory and the data
memory through the AXI4 manager.

Top-level ports
===============

``gj_dsp`` takes the build as the parameter ``Cfg`` (``gj_pkg::GjLargeCfg``
or ``gj_pkg::GjSmallCfg``) and its bus ports as packed structs whose types
are parameters. ``gj_dsp_small`` is the small build with its types filled in.

.. table:: Ports of ``gj_dsp``

   ============== ========= ======================= =============================================================
   Port           Direction Type                    Use
   ============== ========= ======================= =============================================================
   ``clk_i``      in        logic                   the only clock, 400 MHz in the reference flow
   ``rst_ni``     in        logic                   active-low reset, asserted asynchronously, released through a
                                                    two-stage synchronizer
   ``dma_req_o``  out       ``dma_req_t``           DMA AXI4 manager requests (AW, W, AR, B and R ready)
   ``dma_rsp_i``  in        ``dma_rsp_t``           DMA AXI4 manager responses
   ``host_req_i`` in        ``host_req_t``          host AXI4 subordinate requests, 64-bit data, 32-bit address
   ``host_rsp_o`` out       ``host_rsp_t``          host AXI4 subordinate responses
   ``apb_req_i``  in        ``apb_req_t``           APB4 requests, 16-bit address, 32-bit data
   ``apb_rsp_o``  out       ``apb_rsp_t``           APB4 responses
   ``irq_i``      in        logic [31:0]            interrupt lines, rising-edge sensitive
   ``event_o``    out       logic [threads-1:0]     per-thread event, a level until the host clears its cause
   ============== ========= ======================= =============================================================

.. table:: Bus widths per build

   ====================== ============= ============
   Field                  Large build   Small build
   ====================== ============= ============
   DMA data               512 bits      256 bits
   DMA address            40 bits       40 bits
   DMA ID                 3 bits        3 bits
   Host data              64 bits       64 bits
   Host address           32 bits       32 bits
   Host ID                4 bits        4 bits
   ====================== ============= ============

Reset
=====

``rst_ni`` is the block's only reset. While it is asserted, and for two clock
edges after it is released, every ready and valid output of the block is low
(AWREADY, WREADY, ARREADY, BVALID and RVALID of the host port, AWVALID, WVALID,
ARVALID, BREADY and RREADY of the DMA port, and PREADY of APB4), so no port
accepts a transfer while the logic behind it is in reset. ``event_o`` is low.
Every thread is halted with its start PC at 0, every DMA channel is idle and
every control register holds its reset value. The register files,
accumulators and both memories are not reset and hold unknown values until
written.

A reset that arrives in the middle of a burst ends it without a response.
The first transfer after reset can start in the first cycle in which the
block drives its ready signals high again.

When requests meet
==================

.. table:: Outcome when requests meet on one address or resource

   ================================================ ===================================================================
   Case                                             Outcome
   ================================================ ===================================================================
   M0 and M1 of one bundle on overlapping bytes     Encoded M0 takes effect first. An M1 load returns M0's store data,
                                                    and when both store, M1's bytes remain.
   two bundles of one thread on overlapping bytes   program order, whatever the bank conflicts and replays
   two threads on one line                          The order is free. Each access sees the line either before or
                                                    after the other's write, never a mix within one access's bytes
                                                    of one line. Use a semaphore or barrier to order threads.
   a thread and the DMA or the host on one line     The order is free in the same way. A DMA or host write is
                                                    atomic per line.
   the DMA and the host on one line                 The order is free in the same way.
   host write to program memory while a thread      The thread may run the old or the new packet, and a loop body
   fetches                                          already in its loop buffer keeps the old words. Halt the thread
                                                    before you change its code.
   two threads taking one semaphore in one cycle    The lower thread number takes it, and the other waits.
   an interrupt line enabled in several threads     The edge is pending in every enabling thread, and each takes it
                                                    on its own.
   APB writes to a running thread's registers       A start PC write is used at the next start. Protection region and
                                                    breakpoint writes apply from the next cycle. Debug register access
                                                    and a PC write require the thread to be halted, and return PSLVERR
                                                    otherwise.
   APB and a thread's MTCR writing one DMA          Both are applied, the APB write first, so the MTCR value
   register in one cycle                            remains.
   a write of ones to EVENT_CAUSE or SYS_CAUSE and  The new event stays set, whichever bits the write clears.
   a new event in one cycle
   a PERF_CTRL clear while events are counted       The counters restart from zero. The control unit's section on
                                                    performance counters gives the first counted cycle of each.
   ================================================ ===================================================================

Units
=====

The sections below give what each unit shows at its own boundary inside the
block, its registers and the rules that the sections above leave to it.

.. include:: interface/ctrl.rst

.. include:: interface/host.rst

.. include:: interface/dma.rst

.. include:: interface/fetch.rst

.. include:: interface/issue.rst

.. include:: interface/scalar.rst

.. include:: interface/vector.rst

.. include:: interface/lsu.rst
