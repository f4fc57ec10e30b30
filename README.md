# Gwangju-DSP

Gwangju-DSP is a four-thread, eight-slot VLIW vector DSP for 5G and 6G
baseband processing, written in SystemVerilog. Each cycle the thread
scheduler merges whole bundles from several threads onto disjoint slots. A
compiler-timed scoreboard absorbs only the delays that thread merging and
replays add. Vector loads and stores go to an eight-bank data memory, and an
access that loses a bank is replayed without stopping issue, unless the
thread runs out of replay credits. A 2D DMA, an AXI4 host port, APB4
registers and 32 interrupt lines connect it to the SoC.

## Block diagram

```
     host AXI4 (64b)          APB4            irq_i[31:0]          event_o
           |                    |                  |                  ^
      +----v----+     +---------v------------------v------------------+--+
      | gj_host |     | gj_ctrl: registers, commit, run control, debug, |
      +--+---+--+     | interrupts, semaphores, barrier, protection    |
  program|   |data    +--+-----------------+--------------------+-------+
  memory |   |memory     | redirect, run   | kill, release       | DMA registers
      +--v---+------+    |                 |                  +--v--------+
      |  gj_fetch   |<---+                 |                  |  gj_dma   |--> AXI4 manager
      | 64 KiB PM,  |                      |                  | 8 channels|    (512b or 256b)
      | align, loop |                      |                  +--+-----+--+
      | buffers     |                      |                     |     |
      +------+------+                      |              +------v-----v-----------+
             | one bundle per thread       |              |        gj_lsu          |
      +------v------+    +-----------+     |              | 8 banks, replay        |
      |   gj_dec    |--->| gj_sched  |-----+              | buffers, forwarding,   |
      | scoreboard  |    | 8 slots   |                    | 4 return lanes         |
      +-------------+    +-----+-----+                    +-----^------------+-----+
                               | RD, EX1 .. EX4                 |            |
     +------------+------------+-------------+------------------+            |
     |            |            |             |                               |
 +---v----+  +----v---+  +-----v-------+  +--v-----+  +--------+  +----------v--+
 | V0  V1 |  |   V2   |  | S0  S1  C   |  | M0  M1 |  | gj_vrf |  | load lanes   |
 | gj_vmac|  | gj_valu|  | gj_scalar   |  | gj_agu |  | vectors|  | to registers |
 +--------+  +--------+  +-------------+  +--------+  +--------+  +--------------+
```

## Features

- Four threads (two in the small build) merged onto eight slots V0, V1 (vector
  MAC), V2 (vector ALU, shuffle, reductions, Gold code generator), M0, M1
  (load and store with address update), S0, S1 (scalar) and C (control), with
  twin-slot steering and a rotating priority with a programmable issue share
  and wait bound per thread.
- Bundles of one to eight 32-bit operations packed into 256-bit fetch
  packets, an align unit per thread, a 32-bundle loop buffer per thread and
  zero-overhead loops three deep with a committed loop copy.
- Declared latencies (scalar 1, multiply 2, vector MAC 3, load 4) with a
  per-thread scoreboard that interlocks only what merging and replays delay.
- 512-bit SIMD (256-bit in the small build) with 32 16x16 multipliers per MAC
  slot, real and complex MAC into 40-bit accumulators, rounding and
  saturating readout, lane shuffle, max and argmax, soft-bit sign flip and a
  per-thread NR Gold sequence generator with jump-ahead.
- Eight address registers per thread with linear, circular and bit-reversed
  post-update.
- A 256 KiB data memory (128 KiB small) in eight byte-masked banks, unaligned
  vector access over two lines and over the top of memory, a replay queue
  per bank in age order, replay buffers of 8 entries per thread beside 10
  for the accesses between IS and the registered credit return (18 credits
  per thread), store-to-load forwarding and four return lanes.
- An eight-channel 2D DMA with up to 16 read and 8 write bursts in flight,
  one AXI ID per write burst slot so that write responses complete in any
  order, a line buffer of up to one line per bank in each stream so that a
  stream takes any free bank among its lines, per-channel error cause and
  address registers, and a protection check of every line moved by a channel
  that a thread started.
- A host port into both memories, and APB registers for run control, halt,
  single-step with every command defined in every thread state, four
  breakpoints per thread, access to every register of a
  halted thread (vectors, accumulators, control registers and the PC
  included), interrupts, events, eight line-granular protection regions per
  thread, semaphores, a barrier and performance counters.
- Precise faults per bundle, taken in EX2, while other threads run on.

The register map for software is `sw/gj_dsp_regs.h`. The specification is in
`doc/`: `isa.rst` (instruction set), `architecture.rst` (pipeline and unit
contracts), `interface.rst` (ports, registers and ordering rules),
`verification.rst` (test plan) and `design_review.rst` (review findings and
the tests that cover them).

## Builds

| Build | Threads | Vector width | Data memory | DMA AXI4 data | Top |
|---|---|---|---|---|---|
| Large | 4 | 512 bits | 256 KiB | 512 bits | `gj_dsp` (`rtl/gj_large.f`) |
| Small | 2 | 256 bits | 128 KiB | 256 bits | `gj_dsp_small` (`rtl/gj_small.f`) |

## Getting started

Run every command from the repository root. CI runs:

```
make lint test elab formal mutants coverage
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Every test in `dv/tests/*.list` in the simulator, from random initial state with assertions on |
| `make elab` | Elaboration of both builds by the synthesis tool, refusing latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the FIFO, the arbiter, the thread scheduler, the semaphores and barrier, the scoreboard, the DMA's bursts in flight with its idle and stop rules, and the load-store unit's credits, entries, queues, waits, order and progress |
| `make mutants` | The 30-row mutant table of deliberate test bugs, each applied to a copy and run against its test |
| `make coverage` | Every test of `dv/tests/*.list` again in Verilator, with line, branch and cover point coverage of the RTL |
| `make model` | Murphi models of the replay protocol (outside CI) |
| `make synth` | Synthesis of the large build to ASAP7 at 400 MHz, with the worst path of every unit (outside CI) |
| `make -f syn/units/units.mk UNIT=...` | Synthesis of one unit with its own constraints (`fetch`, `issue`, `lsu`, `vmac`, `vrf`, `valu`, `ctrl`, `scalar`, `agu`, `dma`, `host`) |
| `make pnr` | Place and route of the units listed below, equivalence of each routed netlist, and a gate-level test of the small build (outside CI) |

`make synth`, the unit runs and `make pnr` need `FLOW_HOME` to point to
OpenROAD-flow-scripts, whose ASAP7 platform supplies the cell libraries and
the RAM macros. The tools that run each step, and their versions, are listed
in `tools/README.rst`. Lint waivers are in `rtl/common/lint_waivers.vlt` or
inline, each with its reason.

`make pnr` lays the block out unit by unit from one config and one SDC
(`syn/pnr/README.rst`). The register file and the load-store unit are laid
out at the small build's sizes, and decode is laid out joined with the
scheduler as the issue stage. The test plan is `doc/verification.rst`.

## Results

Every figure names the command that measured it. Targets are the
requirements' figures.

| Measure | Target | Result | Measured by |
|---|---|---|---|
| Tests | all pass | 314 of 323 pass in `.ci/run` on a clean clone of `8b1730c` (`make test` 789 s); the known issues `kern_smt`, `kern_replay_full`, `kern_replay_full_small`, `kern_replay_tail`, `kern_replay_tail_filed`, `kern_replay_tail_filed_long`, `kern_replay_tail_filed_small`, `verif_dmabuf_starve_out` and `verif_small_dmabuf_starve_out` fail | `make test` |
| Lint, both builds | no warnings | no warnings | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Formal proofs | proved, or bounded with the depth stated | 34 tasks passed in 1,144 s with two jobs beside `make test` and `make coverage`, in `.ci/run` on a clean clone of `8b1730c`: FIFO, arbiter, scheduler (four threads bounded at 12 cycles for issue, credits, waits and the urgent group, and unbounded for the bundles in RD; two threads unbounded, without the share property), semaphores and barrier at 2 and 4 threads, scoreboard, the DMA in layered induction tasks with the streams' bank grant bounds, and the load-store unit's books, queues, waits, order and progress bounded at 7 or 8 cycles, with the cover tasks. The scheduler's share proof (`dv/formal/sched_share.sby`) has not finished and is kept out of the run | `make formal` |
| Mutants | 30 rows, at most two waived | 31 killed, none waived or skipped, in 115 s, in `.ci/run` on a clean clone of `8b1730c` | `make mutants` |
| CI command in a clean clone | about 30 minutes on 8 cores, well inside 120 on 2 | 28 minutes on 8 cores for `.ci/run` on a clean clone of `8b1730c` with an empty HOME, passed (lint 39 s, then `make test` 789 s, `make elab` 7 s and `make coverage` 863 s beside `make formal` 1,144 s and `make mutants` 115 s). Two cores were not measured | `.ci/run` |
| Line and branch coverage | at least 90% each, every cover point hit | line 98.3% (1,129 of 1,148), branch 99.1% (1,277 of 1,288), 308 of 308 cover points, with every test passing in Verilator but the nine known issues, in `.ci/run` on a clean clone of `8b1730c` | `make coverage` |
| Four kernels together over the best alone | at least 1.6 | 1.282 (4.103 against 3.200 operations per cycle over 20,015 cycles) | `kern_smt` in `make test` |
| Issue-stall cycles under random vector traffic and DMA | 0 | met in every run of the replay waits table below | `dv/run_seeds.sh` over the lines of that table |
| Longest replay | at most 12 cycles | not met in the large build (replay waits table) | `dv/run_seeds.sh` over the lines of that table |
| Replays within 3 cycles | 99th percentile | not met in either build (replay waits table) | `dv/run_seeds.sh` over the lines of that table |
| DMA beats busy, 20 to 200 cycles latency | at least 90% | 100.0% in, 99.9% out (64-beat bursts); at the reset burst length of 16 beats 98.2% in and 85.7% out (large), 100.0% in and 84.9% out (small); table below | `kern_dma`, `dma_perf`, `dma_perf_small` |
| Protocol models | no error within 5 minutes | `make model` was not run on the present models; the pipeline model alone (two threads, with the queue stage) found no error in 91 s (218,965 states). Earlier, under load, the message model passed in 285 s (601,997 states) and the pipeline model's compile took 294 s | `make model` |
| Whole block at 2.5 ns | slack at least 0 | -553.9 ps, 420,660 µm² with the RAM macros, in the load-store unit (bank 6's queue head into bank 3's); groups below | `make synth` |

`dma_perf` and `dma_perf_small` move rows of one burst each, in each
direction. The bound is the limit that 16 read and 8 write bursts in flight
set for a row of L beats (16 x L / (L + 110) for reads and 8 x L / (L + 110)
for writes, at most 100%).

| Row length | Read, large | Read, small | Read bound | Write, large | Write, small | Write bound |
|---|---|---|---|---|---|---|
| 4 beats | 36.4% | 36.1% | 56.1% | 26.4% | 26.3% | 28.1% |
| 8 beats | 68.2% | 66.9% | 100% | 50.0% | 50.1% | 54.2% |
| 16 beats | 98.2% | 100.0% | 100% | 85.7% | 84.9% | 100% |
| 64 beats | 100.0% | 100.0% | 100% | 100.0% | 100.0% | 100% |

### Replay waits

Each row runs one line of `dv/tests/stream.list` or `dv/tests/kernels.list`
with `dv/run_seeds.sh` over the seeds given, on the present RTL. The figures
describe these runs only, and other seeds of the same traffic can do worse.
Every run had 0 issue-stall cycles and matched the model's data, and no run
failed for any reason other than the replay targets. The share within 3
cycles is WAIT_SHORT over REPLAYS. `doc/verification.rst` gives each line's
traffic.

| Line | Traffic | Seeds | Lowest share within 3 cycles | Runs under 99% | Longest wait (cycles) | Runs with a wait over 12 cycles |
|---|---|---|---|---|---|---|
| `kern_replay_full` | every thread, inbound and outbound DMA streams | 1 to 100 | 91.92% (seed 24) | 97 | 17 (seed 49) | 8 (seeds 21, 29, 36, 40, 49, 58, 78, 85) |
| `kern_replay_full_small` | the same, small build | 1 to 100 | 90.72% (seed 94) | 65 | 12 (seeds 32, 56) | 0 |
| `kern_replay` | every thread, one inbound DMA stream | 1 to 100 | 93.09% (seed 58) | 32 | 10 (seed 58) | 0 |
| `kern_replay_small` | the same, small build | 1 to 100 | 94.56% (seed 24) | 15 | 7 (seed 91) | 0 |
| `kern_replay_tail` | each thread in its own area, both transfers restarted as they end | 1 to 400 | 64.80% (seed 276) | 248 | 16 (seed 276) | 4 (seeds 221, 276, 333, 389) |
| `kern_replay_tail_small` | the same, small build | 1 to 400 | 73.00% (seed 276) | 72 | 10 (seed 276) | 0 |
| `kern_replay_tail_filed` | filed draw 0 of that traffic | 1 to 40 | 83.93% (seed 14) | 40 | 14 (seeds 18, 30) | 3 (seeds 14, 18, 30) |
| `kern_replay_tail_filed_long` | filed draw 1 | 1 to 40 | 81.29% (seed 29) | 40 | 15 (seeds 3, 37) | 16 |
| `kern_replay_tail_filed_small` | filed draw 2, small build | 1 to 40 | 83.63% (seed 29) | 40 | 7 (6 seeds) | 0 |

The full lines also time each replayed load. In these runs the loads' 99th
percentile reaches 7 cycles in the large build and 6 in the small one,
against 3. The replay tail lines restart the DMA through host polling, so in
these runs the streams move data on 71.4% to 90.2% of cycles inbound and
61.6% to 80.4% outbound rather than at their full rate. The load-store
unit's own testbench misses both targets too, and the LSU chapter gives its
figures and those of the overload case, which is outside the
specification's traffic.

Unit synthesis runs are netlist timing before placement at the ASAP7 slow
corner, with the port budgets of `syn/units/README.rst`, which also gives
the worst path of each run.

| Unit | Worst setup slack at 2.5 ns | Area (µm²) | Measured by |
|---|---|---|---|
| Front end | +229.6 ps | 32,005 | `make -f syn/units/units.mk UNIT=fetch` |
| Issue stage (decode and scheduler) | +67.0 ps | 11,493 | `UNIT=issue` |
| Load-store unit with replay queues | -612.8 ps | 228,553 | `UNIT=lsu` |
| Vector MAC | +44.7 ps | 50,974 | `UNIT=vmac` |
| Vector register file | +46.7 ps | 59,697 | `UNIT=vrf` |
| Vector ALU and Gold generator | +4.8 ps | 5,031 | `UNIT=valu` |
| Control unit | +120.9 ps | 4,417 | `UNIT=ctrl` |
| Scalar unit | +39.9 ps | 11,755 | `UNIT=scalar` |
| AGU | +143.5 ps | 5,385 | `UNIT=agu` |
| DMA with line buffers | +19.3 ps | 15,236 | `UNIT=dma` |
| Host port | +146.8 ps | 779 | `UNIT=host` |

`make synth` gives the worst setup slack of every unit's path group in the
whole block, to the group's registers and from them, on the present RTL
(`0542189`). A group's figure moves with the worst path elsewhere in the
block (`syn/units/README.rst`), so the unit runs above are the figures to
compare.

| Group | Slack to | Slack from | Group | Slack to | Slack from |
|---|---|---|---|---|---|
| `u_fetch` | +397.2 ps | +288.5 ps | `u_vmac` | -73.6 ps | -73.6 ps |
| `u_dec` | -105.9 ps | +46.3 ps | `u_valu` | +152.3 ps | +152.3 ps |
| `u_sched` | -188.2 ps | -188.2 ps | `u_lsu` | -553.9 ps | -553.9 ps |
| `u_scalar` | +132.6 ps | -92.8 ps | `u_dma` | -231.4 ps | -231.4 ps |
| `u_agu` | +92.8 ps | -366.8 ps | `u_host` | -97.4 ps | +253.5 ps |
| `u_vrf` | +178.0 ps | +1,034.5 ps | `u_ctrl` | -92.8 ps | +30.8 ps |
| `u_rst_sync` | +2,307.7 ps | +1,962.4 ps | outputs | +246.8 ps | |

Layout results at 400 MHz with the slow (WC) and fast (BC) corners, from
`make pnr-unit PNR_UNIT=...` or `make pnr` as `syn/pnr/README.rst` gives for
each row. Cells are standard cells after layout without fill.

| Unit | Size | Cells | Area (µm²) | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Routed netlist equal to RTL | RTL |
|---|---|---|---|---|---|---|---|---|
| `host` | full | 10,189 | 1,117.3 | +233.7 / +598.9 | +63.0 / +19.2 | 0 | proved | present |
| `fetch` | full | 100,133 | 11,189.0 + 25,204 macros | +304.1 / +373.4 | +35.7 / +11.8 | 0 | proved | present |
| `issue` | full | 116,244 | 13,229.2 | +334.2 / +640.1 | +68.8 / +17.1 | 0 | proved | present |
| `sched` | full | 21,653 | 2,231.9 | +193.4 / +609.0 | +55.5 / +16.7 | 0 | proved | present |
| `scalar` | full | 114,512 | 13,944.0 | +31.8 / +117.4 | +45.8 / +11.6 | 0 | proved | present |
| `agu` | full | 56,784 | 6,252.8 | +359.3 / +664.9 | +73.4 / +15.1 | 0 | proved | present |
| `vrf_small` | small | 173,006 | 20,566.4 | +149.2 / +544.9 | +53.9 / +19.2 | 0 | proved | present |
| `vmac` | full | 499,305 | 61,137.8 | +133.8 / +590.3 | +66.6 / +13.8 | 0 | proved | present |
| `valu` | full | 49,096 | 5,704.9 | +51.6 / +126.1 | +51.5 / +11.4 | 0 | proved | present |
| `lsu_small` | small | 421,370 | 49,967.8 + macros | +34.5 / +220.4 | +46.6 / **-6.1** | 0 | not proved (the check was stopped before its verdict) | earlier (replay queues before the DMA line buffers), under the earlier 125 ps input hold credit |
| `dma` | full | 166,649 | 19,940.8 | +36.1 / +108.6 | +49.7 / +12.4 | 0 | proved | present |
| `ctrl` | full | 45,719 | 5,671.6 | +307.0 / +720.4 | +57.5 / +16.1 | 0 | proved | present |

Every unit but `lsu_small` was laid out with the present constraints, which
credit every unit input with 30 ps of minimum delay, just under the fastest
flip-flop clock-to-Q at the fast corner, so that each path between units is
checked for hold by its receiving unit. `syn/pnr/README.rst` gives the hold
margin left for assembling the block. "Earlier" marks a layout of RTL that
has changed since. `make pnr` as one uninterrupted run of every unit has
not passed. `make pnr-gate` passed on the present RTL (`0542189`): the whole
small build, synthesized to 814,453 cells, ran the scalar case from unknown
register values to a matching register dump, with every control output
known in every cycle after reset.

The issue-stall counter counts cycles in which a ready bundle was held back
for lack of replay credits, the only way the memory system can stop issue.

## Known issues

Every failing test, missed target and missing feature is listed here with
its reason. `dv/known_issues.txt` holds the failing tests in the form the
test runner reads.

- `kern_smt`: four kernels together issue 1.282 times the best kernel alone,
  under the required 1.6. The kernels' own slot mix bounds the ratio at about
  1.42 on eight slots, because the FIR and the equalizer need V0 and V1, and
  the Gold and butterfly kernels need V2, in nearly every bundle.
- `kern_replay_full`, `kern_replay_full_small`, `kern_replay_tail`,
  `kern_replay_tail_filed`, `kern_replay_tail_filed_long` and
  `kern_replay_tail_filed_small` fail on the specification's replay targets.
  The large-build lines miss both targets and the small-build lines the
  99% target, as the replay waits table gives. The wait monitor gives most
  of the long waits' cycles to older replays at the head of the bank's
  queue and most of the rest to forced DMA grants, in the runs that
  `doc/interface/lsu.rst` tabulates.
- `kern_replay`, `kern_replay_small` and `kern_replay_tail_small` pass with
  the seeds of their lines, but other seeds miss the 99% target (replay
  waits table).
- `verif_dmabuf_starve_out` and its small twin: with one bank taken by
  thread stores in every cycle, an outbound transfer keeps 80.3% of W beats
  busy against 90% (73.0% with one line per stream). The stream reads around
  the busy bank, but the line on it is sent on W in order and waits for its
  forced grant.
- Timing at 400 MHz is not met everywhere. The load-store unit misses its
  unit run by 612.8 ps on the present RTL, from one bank queue's head into
  another's, and its paths from `mreq_i` straight to the host and DMA read
  grants miss by 403.5 ps and 228.0 ps behind that path
  (`syn/units/README.rst`). The queue heads and the count of returned
  entries are the paths to re-stage next. In the whole block
  (`make synth` on `0542189`) the load-store unit misses by 553.9 ps, and
  eight other groups miss as well (group table above), though each of those
  units meets in its own unit run. A group's figure follows the worst path
  elsewhere in the block, and the groups of unchanged units moved by up to
  311 ps between two `make synth` runs (`syn/units/README.rst`).
- The load-store unit has no layout on its present RTL or under the present
  hold credit. The small load-store layout of the replay queues before the
  DMA line buffers (`make pnr-unit PNR_UNIT=lsu_small`) met setup at both
  corners (+34.5 ps and +220.4 ps) and missed hold at the fast corner by
  6.1 ps, and its routed netlist was not proved. `make pnr` as one run was
  not run on the present RTL.
- The replay bound that the LSU chapter derives for the queues is 14,817
  cycles in the large build (3,708 small), because it lets every entry ahead
  of every oldest entry and every forced grant fall on the entry's own
  banks. It is far from tight, but no tighter bound has been derived.
- The formal proofs are bounded where the unbounded ones did not finish:
  the load-store unit's tasks at 8 cycles (7 for its books and queues), and
  the scheduler's four-thread check of issue, credits, waits, the urgent
  group and shares at 12 cycles. The scheduler's RD properties at four
  threads, its two-thread tasks and every other job are unbounded. The
  scheduler's share property is not proved. Its two-thread proof
  (`dv/formal/sched_share.sby`) left it undecided after 600 s and after
  3,000 s on the ranking before the floor group and was not run again, so
  it is kept out of `make formal`. The urgent group property takes the
  group from the scheduler's register, and a property that a thread behind
  its floor pace joins the group was left undecided at two threads, so the
  floor and share rows are checked only in simulation (`issue_share`,
  `formal_sched_sva`, `sys_issue_share`). The margin of 3 bundles per
  thread in the share rows' loads rests on cycle models kept outside the
  repository. The load-store proofs run at
  two threads of two credits on two banks, and the DMA proof with two active
  channels and single-beat bursts, with every region open, so no DMA
  protection stop is proved. The stamp order of the lane ranks rests on the
  replay bound and is checked only in simulation.
- The small build's block reset case (`verif_small_dmabuf_block_reset`)
  found no line held in the streams at the reset, so only the large case
  resets with lines held, and the DMA unit case `dma_reset_held` does not
  check that lines were held at the reset.
- The scalar unit's load lanes (`lane_data_i`) still drive about 70 loads
  without a buffer or register stage; its unit run meets with them.
- `make model` runs past its five minutes on a loaded machine, because the
  compile of the generated C is part of the time. The models hold no
  protection or faults, kill only one access of thread 1, and leave out the
  host, the DMA read stream and three of the four return lanes.
- DMA write bursts of 16 beats, the reset burst length, keep 85.7% of write
  beats busy (84.9% small) against 90%. Longer bursts meet the target, and
  rows shorter than about 14 beats cannot reach it on writes with 8 bursts in
  flight. A channel's reads return in order, so 8-beat inbound rows reach
  68% against a bound of 100%.
- The DMA's `writes` proof took about 1,300 s under a load of about 50,
  close to the 1,800 s limit of a task, and timed out once under that load.
- Two Verilator 5.052 code generation faults are worked around in the
  testbench, as `dv/coverage/README.rst` describes.
