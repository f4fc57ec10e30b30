Fetch and align
===============

The front end (``gj_fetch``) holds the 64 KiB program memory and delivers one
aligned bundle per thread on ``bundle_o``. Each cycle the program memory reads
one 256-bit packet for one thread, or serves the host port instead. Every
thread has its own fetch queue of four packets, an align unit that cuts the
next bundle out of the queue, the front-end copy of its three loop levels and
a loop buffer of 32 bundles. A thread that runs a short innermost loop plays
it from its buffer and leaves the program memory port to the other threads.

Ports
-----

.. table:: Ports of ``gj_fetch``

   ==================== ====== ============================================ ==================================================
   Port                 Dir    Type                                         Use
   ==================== ====== ============================================ ==================================================
   ``clk_i``            in     ``logic``                                    clock
   ``rst_ni``           in     ``logic``                                    active-low reset, asynchronous assertion
   ``redirect_i``       in     ``gj_redirect_t [threads]``                  restart a thread at a PC with its loop levels
   ``run_i``            in     ``logic [threads]``                          thread may request packets
   ``regions_i``        in     ``gj_region_t [threads][8]``                 protection regions, execute permission used here
   ``bundle_o``         out    ``gj_fe_bundle_t [threads]``                 aligned bundle, registered
   ``bundle_ready_i``   in     ``logic [threads]``                          decode takes ``bundle_o[t]`` this cycle
   ``pm_req_i``         in     ``gj_pm_req_t``                              host access to one packet
   ``pm_wdata_i``       in     ``logic [256]``                              host write data
   ``pm_gnt_o``         out    ``logic``                                    host access granted this cycle
   ``pm_rdata_o``       out    ``logic [256]``                              host read data, two cycles after a read grant
   ==================== ====== ============================================ ==================================================

Bundle output
-------------

``bundle_o[t]`` is a register. A bundle that is valid stays unchanged until
a cycle in which ``bundle_ready_i[t]`` is high, and the next bundle can be
presented in the following cycle, so you get one bundle per cycle per thread
while decode keeps ``bundle_ready_i[t]`` high.

.. table:: Fields of ``gj_fe_bundle_t``

   =========== =====================================================================
   Field       Contents
   =========== =====================================================================
   valid       a bundle is presented
   pc          byte address of the first operation word
   next_pc     ``pc + 4 * num_ops``, modulo 2\ :sup:`16`
   num_ops     1 to 8, or 0 for a faulted bundle
   fault       ``FaultNone``, ``FaultFetch`` or ``FaultExec``
   ops         operation words, word 0 first, words from ``num_ops`` up are zero
   =========== =====================================================================

A bundle holds the words from its PC up to and including the first word whose
stop bit (bit 31) is set. If eight words pass without a stop bit, the bundle
is those eight words, and decode will find it illegal. A bundle may cross a
packet boundary.

Redirect and timing
-------------------

When ``redirect_i[t].valid`` is high for one cycle, the thread drops its
fetch queue, its align state, its loop buffer playback and the bundle in
``bundle_o[t]``, even if ``bundle_ready_i[t]`` is high in that cycle. It then
fetches from ``redirect_i[t].pc`` (bits 1:0 are ignored) and loads its three
loop levels from ``redirect_i[t].loops``. A thread that has not been
redirected since reset fetches nothing.

A redirected thread requests its first packet in the redirect cycle, ahead of
every thread that was not redirected. When the first bundle lies in one
packet and the host does not take the cycle, the bundle is presented three
cycles after the redirect.

.. table:: Timing of a redirect in cycle r

   ===== =================================================================
   Cycle Event
   ===== =================================================================
   r     ``redirect_i[t].valid``, packet request for the new PC
   r+1   packet read data written into the fetch queue
   r+2   align extracts the bundle, registered at the end of the cycle
   r+3   ``bundle_o[t].valid`` is high
   ===== =================================================================

``run_i[t]`` low stops the thread's packet requests. The thread still
presents the bundles it can align from packets already in its queue.

Program memory and the host port
--------------------------------

The host port has priority. A request on ``pm_req_i`` is granted in the same
cycle (``pm_gnt_o``), except while ``rst_ni`` is low and in the first cycle
after its release. The front end registers the granted access and performs
it in the next cycle, which it takes from every thread. The threads can still
use the memory in the grant cycle. Read data appears on ``pm_rdata_o`` two
cycles after a read grant and holds until the next read of the memory. A
write replaces the whole packet.

In every other cycle the port serves one thread whose queue has room (counting
the packet in flight), whose ``run_i`` is high and which is not playing from its
loop buffer. Threads that were redirected, or that loop back to a body that is
not buffered, go first. Among equals the grant rotates.

The order of a host write and a fetch of the same packet is free. A thread
that has already fetched the packet, or holds a bundle from it in its loop
buffer, may go on using the old words until its next redirect. To run new
code, write it first and then redirect the thread to it.

Zero-overhead loops
-------------------

Each thread keeps a speculative copy of its loop levels 0 to 2
(``gj_loop_t``). The innermost active level is the active level with the
highest number. When a bundle is aligned whose ``next_pc`` equals the
``end_pc`` of the innermost active level, the front end does one of two
things:

* if ``count`` is above 1, it decrements ``count`` and continues at
  ``start``,
* otherwise it makes the level inactive and continues at ``end_pc``.

Outer levels are checked on later bundles in the same way. Every redirect
replaces the copy with the committed one that comes with it.

Loop buffer
-----------

Each thread has a buffer of 32 entries, one bundle per entry, whatever its
size. Filling starts when a bundle whose PC equals ``start`` of the innermost
active level is aligned from the fetch queue. Each following bundle of the body
is written to the next entry. When the bundle that ends the body is written
and the count continues, the thread plays the following iterations from the
buffer at one bundle per cycle, including the step from the last bundle back
to the first. While it plays, the thread requests no packets.

Playback stops when the level becomes inactive or on a redirect. The thread
then continues at ``end_pc`` from the packets still in its queue, which were
fetched past the body during the filling pass. A body of more than 32
bundles is not buffered and every iteration is fetched again from program
memory, with the refill of a redirect at each loop-back. A loop that is entered
in the middle of its body, for example after an interrupt return, fills the
buffer on its next full pass.

Faults
------

Each aligned bundle is checked in this order:

#. A PC at or past the end of program memory, which the front end reaches
   after a bundle that ends on the last word, gives ``FaultFetch`` with
   ``pc`` equal to 0.
#. A PC in a line outside every enabled region of the thread with execute
   permission gives ``FaultExec``. This check needs no packet.
#. A bundle that would need a word past the end of program memory gives
   ``FaultFetch``.
#. A bundle whose last word lies in the next line, when that line is outside
   every enabled region of the thread with execute permission, gives
   ``FaultExec``.

Execute permission is checked by line, with the line size of the build (64
bytes in the large build and 32 in the small one), and the line number is
compared with the lines of each region's ``base`` and ``limit``, both
included. The low bits of ``base`` and ``limit`` are ignored, as the control
unit's region registers read them as zero and one. The PC is zero-extended
to 32 bits. A bundle holds at most 32 bytes, so it touches the PC's line and
at most the next one, and the two checks above cover every byte of it. The
lines of one bundle may lie in different regions. For example, in the large
build, with execute regions [0x0000, 0x4fff] and [0x5000, 0x503f] and no
other, a bundle of four words at 0x4ff8 is not faulted, and a bundle of four
words at 0x5038 gives ``FaultExec`` at 0x5038.

The front end registers ``regions_i`` and looks up the permission of the
align line and of the next line one cycle ahead, so a change of a region
applies to bundles aligned from the third cycle after it. After a redirect
or a loop-back the lookup of the new line takes one cycle, which the refill
of the fetch queue hides, so a bundle faulted on its PC is presented three
cycles after a redirect at the earliest, like any other. Bundles played from
the loop buffer are not checked again, because they were checked when the
buffer was filled. A change of ``regions_i`` reaches a buffered body when
playback ends or at the next redirect.

A faulted bundle has ``num_ops`` equal to 0, ``next_pc`` equal to ``pc`` and
all words zero. After it the thread aligns and fetches nothing more until
its next redirect.

Reset
-----

``rst_ni`` clears every queue, loop level, loop buffer state and output valid
bit. Program memory and the loop buffer contents are not reset. After reset
every thread waits for its first redirect.

For a host write, the program memory's write enable, address and data all
come from registers. Reset clears the write enable at once, while the address
and data registers have no reset and hold until the next clock edge. A reset
during a host write therefore drops the write, or lets the packet be written
whole when it arrives too close to the clock edge, and every packet that the
host did not write keeps its contents. Packets written before the reset
remain. A host access that has been granted but not yet performed when reset
arrives is dropped.

Verification
------------

The unit testbench ``tb_fetch`` loads a random program through the host port
and compares every bundle that decode would take with a reference model in
the testbench, which computes the expected stream from the packed words and
the rules above. It runs in ``make test`` from ``dv/tests/fetch.list``, on
seeds 1 to 3 for the large build and seed 1 for the small build
(``tb_fetch_small``).

.. table:: Phases of ``tb_fetch``

   ==================== ==========================================================================
   Phase                Checks
   ==================== ==========================================================================
   preload, host reads  host writes of all 2048 packets, reads compared with the image
   latency              40 redirects with the other threads fetching, bundle after 3 cycles
   stream               20,000 cycles of all threads, random redirects, backpressure, ``run_i``
                        gaps, host reads and writes interleaved
   loops                counts 1 to 5 with bodies of 1 to 40 bundles on random levels, bundles
                        taken from the buffer equal to ``body * (count - 1)`` for bodies up to 32
                        and 0 above
   nested               an inner buffered level inside an outer level
   loop redirects       redirects into loop bodies at random times
   full body            32 eight-word bundles starting at word 3 of a packet played from the
                        buffer with no gap, and the same with 33 bundles fetched from memory
   short bodies         bodies of 1 to 4 bundles played with no gap
   faults               execute faults at region edges and in a gap, fetch faults on every start
                        word of the last two packets
   lines                a bundle that runs into a line without execute permission (faulted), one
                        that ends on the last byte before such a line (the next bundle faulted),
                        one that runs into an execute line of another region and on out of it,
                        and bundles that cross into the top line of a region that ends at or
                        past the top of program memory (not faulted, then ``FaultFetch`` at 0)
   execute maps         60 trials per thread of random execute regions of one to six lines, each
                        run from a random start until its first fault, and at least one bundle
                        faulted on the line after its PC's line
   ==================== ==========================================================================

In every phase the testbench fails if a thread is granted the program memory
port while the model says it plays from its buffer, and if a held bundle
changes. Assertions in the unit check that a held bundle stays stable, that a
fetch queue never overflows, that at most one packet request is made per
cycle, that a granted host access reaches the memory in the next cycle and
that the write address and data are stable while the write enable is high.
The top-level case ``sys_reset_pm_write`` resets the block in host write
cycles at five offsets within the clock period, checks on the memory's pins
that the write address and data move only at a rising clock edge, and reads
the whole memory back after each reset.
