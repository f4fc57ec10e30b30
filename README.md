# Gwangju-DSP

Gwangju-DSP is a four-thread, eight-slot VLIW vector DSP for 5G and 6G
baseband processing, written in SystemVerilog. Each cycle the thread
scheduler merges whole bundles from several threads onto disjoint slots. A
compiler-timed scoreboard absorbs only the delays that thread merging and
replays add. Vector loads and stores go to an eight-bank data memory, and an
access that loses a bank is replayed without stopping issue. A 2D DMA, an
AXI4 host port, APB4 registers and 32 interrupt lines connect it to the SoC.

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
  order, per-channel error cause and address registers, and a protection
  check of every line moved by a channel that a thread started.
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
| Tests | all pass | 276 of 280 pass; the known issues `kern_smt`, `kern_replay_full`, `kern_replay_full_small` and `kern_replay_small` fail. In a clean-clone run of `.ci/run` on `d907798` 274 passed, and the two issue-stage cases that failed there on the credit count of 18 were then fixed and passed alone | `make test` | `make test` |
| Lint, both builds | no warnings | no warnings | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Formal proofs | proved, or bounded with the depth stated | 31 tasks passed in 2,675 s with two jobs beside `make test`: FIFO, arbiter, scheduler (four threads bounded at 12 cycles, two threads unbounded), semaphores and barrier at 2 and 4 threads, scoreboard, the DMA in nine layered induction tasks, and the load-store unit's books, queues, waits, order and progress bounded at 7 or 8 cycles, with the cover tasks | `make formal` |
| Mutants | 30 rows, at most two waived | 30 killed, none waived, in 841 s |  `make mutants` |
| CI command in a clean clone | about 30 minutes on 8 cores, well inside 120 on 2 | not measured in full on the present code. A clean-clone run on `d907798` took 64 s for lint, 2,524 s for `make test`, 2,675 s for `make formal` and 841 s for `make mutants` beside it, while `make synth`, the load-store unit's unit run and a layout shared the eight cores, and it stopped after `make test` on the two issue-stage failures, so `make elab` and `make coverage` did not run in it. On such a machine `make test` alone runs past the half-hour aim; on an idle one the run has not been measured. Two cores were not measured | `.ci/run` |
| Line and branch coverage | at least 90% each, every cover point hit | not measured on the present code: a run on `c83b462` was stopped when every top-level test failed at its first cycle in Verilator, because the new per-cycle credit check ran before the first reset, which the check now waits for; on an earlier commit, before the replay queues, line 98.1%, branch 99.1% and 308 of 308 cover points | `make coverage` |
| Four kernels together over the best alone | at least 1.6 | 1.282 (4.104 against 3.200 operations per cycle over 20,015 cycles) | `kern_smt` in `make test` |
| Issue-stall cycles under random vector traffic and DMA | 0 | 0 in every run below | `kern_replay_full`, `kern_replay_full_small`, `kern_replay`, `dv/run_seeds.sh` |
| Longest replay | at most 12 cycles | 7 (large, seed 1) and 10 (small, seed 2) under the full conditions; 70 (41 small) when three threads and both DMA streams share one bank | `kern_replay_full`, `kern_replay_full_small`, `top_lsu_overload` |
| Replays within 3 cycles | 99th percentile | not met under the full conditions: 97.2% (16,738 of 17,226) and a 99th percentile of 4 cycles for the replayed loads (large, seed 1), 95.4% and 5 cycles (small, seed 2); over seeds 1 to 9 of the large build 95.93% to 98.72% (99th percentile 4 to 5), over seeds 1 to 20 of the small build 93.61% to 99.52% (3 to 5); with one inbound stream over seeds 1 to 20, 97.86% to 99.91% (3 to 4), 5 seeds under 99% | `kern_replay_full`, `kern_replay_full_small`, `kern_replay`, `dv/run_seeds.sh` |
| DMA beats busy, 20 to 200 cycles latency | at least 90% | 100.0% in, 99.9% out (64-beat bursts); at the reset burst length of 16 beats 98.2% in and 85.7% out (large), 100.0% in and 84.9% out (small); table below | `kern_dma`, `dma_perf`, `dma_perf_small` |
| Protocol models | no error within 5 minutes | no error, but not within 5 minutes under load: the message model passed in 285 s (601,997 states), and the pipeline model's compile took 294 s at a load of about 55; run alone, the pipeline model found no error in 132 s (219,201 states) | `make model` |
| Whole block at 2.5 ns | slack at least 0 | -499.1 ps, 410,016 µm² with the RAM macros, in the load-store unit (a bank queue head into the entries' wait flags); groups below | `make synth` |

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

Unit synthesis runs are netlist timing before placement at the ASAP7 slow
corner, with the port budgets of `syn/units/README.rst`, which also gives
the worst path of each run.

| Unit | Worst setup slack at 2.5 ns | Area (µm²) | Measured by |
|---|---|---|---|
| Front end | +55.1 ps | 31,878 | `make -f syn/units/units.mk UNIT=fetch` |
| Issue stage (decode and scheduler) | -30.9 ps | 10,990 | `UNIT=issue` |
| Load-store unit with replay queues | -474.4 ps | 222,743 | `UNIT=lsu` |
| Vector MAC | +25.5 ps | 50,148 | `UNIT=vmac` |
| Vector register file | +46.7 ps | 59,697 | `UNIT=vrf` |
| Vector ALU and Gold generator | +4.8 ps | 5,031 | `UNIT=valu` |
| Control unit | +103.7 ps | 4,442 | `UNIT=ctrl` |
| Scalar unit | -0.7 ps | 11,315 | `UNIT=scalar` |
| AGU | +69.4 ps | 4,613 | `UNIT=agu` |
| DMA | +38.1 ps | 13,997 | `UNIT=dma` |
| Host port | +156.7 ps | 805 | `UNIT=host` |

`make synth` gives the worst setup slack of every unit's path group in the
whole block, to the group's registers and from them. A group's figure moves
with the worst path elsewhere in the block (`syn/units/README.rst`), so the
unit runs above are the figures to compare.

| Group | Slack to | Slack from | Group | Slack to | Slack from |
|---|---|---|---|---|---|
| `u_fetch` | +183.0 ps | +183.0 ps | `u_vmac` | -60.9 ps | -60.9 ps |
| `u_dec` | +179.8 ps | +124.4 ps | `u_valu` | +123.2 ps | +123.2 ps |
| `u_sched` | +25.8 ps | +25.8 ps | `u_lsu` | -499.1 ps | -499.1 ps |
| `u_scalar` | +85.7 ps | +85.7 ps | `u_dma` | -96.7 ps | -96.7 ps |
| `u_agu` | -147.3 ps | -265.8 ps | `u_host` | +283.8 ps | +374.2 ps |
| `u_vrf` | +405.1 ps | +939.9 ps | `u_ctrl` | +91.2 ps | +91.2 ps |
| `u_rst_sync` | +2,307.7 ps | +1,962.4 ps | outputs | +374.2 ps | |

Layout results at 400 MHz with the slow (WC) and fast (BC) corners, from
`make pnr-unit PNR_UNIT=...` or `make pnr` as `syn/pnr/README.rst` gives for
each row. Cells are standard cells after layout without fill.

| Unit | Size | Cells | Area (µm²) | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Routed netlist equal to RTL | RTL |
|---|---|---|---|---|---|---|---|---|
| `host` | full | 10,132 | 1,129.1 | +290.2 / +628.6 | +68.7 / +18.9 | 0 | proved | present |
| `fetch` | full | 94,327 | 10,578.8 + 25,204 macros | +332.2 / +391.4 | +31.7 / +16.1 | 0 | proved | present |
| `issue` | full | 115,557 | 13,083.3 | +239.7 / +611.4 | +89.5 / +15.2 | 0 | proved | earlier |
| `sched` | full | 14,616 | 1,542.1 | +290.6 / +628.5 | +55.2 / +15.6 | 0 | proved | earlier |
| `scalar` | full | 103,358 | 13,211.1 | +39.9 / +117.4 | +53.8 / +18.1 | 0 | proved | present |
| `agu` | full | 47,512 | 5,419.6 | +408.7 / +688.0 | +58.9 / +16.6 | 0 | proved | present |
| `vrf_small` | small | 172,602 | 20,645.0 | +165.6 / +546.2 | +103.3 / +20.8 | 0 | proved | present |
| `vmac` | full | 512,833 | 62,923.6 | +73.6 / +505.4 | +54.5 / +16.1 | 0 | proved | earlier |
| `valu` | full | 47,538 | 5,584.4 | +51.6 / +125.8 | +66.1 / +11.4 | 0 | proved | present |
| `lsu_small` | small | 403,657 | 46,063.7 + 44,943 macros | **-164.7** / +183.0 | +58.4 / **-0.9** | 0 | proved | earlier |
| `dma` | full | 147,365 | 17,734 | +83.4 / +139.9 | +49.9 / +15.7 | 0 | proved | present |
| `ctrl` | full | 44,281 | 5,539.4 | +289.5 / +719.0 | +54.2 / +13.3 | 0 | proved | present |

"Earlier" marks a layout of RTL that has changed since. `make pnr` as one
uninterrupted run of every unit has not passed, and `make pnr-gate` has not
been run on the present RTL.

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
- `kern_replay_full`, `kern_replay_full_small`: under the requirements' full
  conditions the replayed loads' 99th percentile wait is 4 cycles in the
  large build and 5 in the small one, against 3, with 0 issue-stall cycles.
  The traffic asks for about 0.74 of the eight banks' capacity, so queueing
  delays some replays past 3 cycles. The DMA streams' line buffers, which
  would let a stream take any free bank among its lines instead of forcing
  one, are not built.
- `kern_replay_small` passes or fails by the simulator's random streams with
  its seed (99.15% in the simulator and 98.61% in Verilator), and
  `kern_replay` misses 99% on 5 of 20 seeds (`dv/run_seeds.sh`), although
  it passes with the seed of its list line.
- Timing at 400 MHz is not met everywhere. The load-store unit misses in its
  unit run (-474.4 ps from the M1 request through the append enables into the write pointer of a bank queue, the better of two runs on the replay queues, where the search before them missed by 600.3 ps). The issue stage misses by 30.9 ps (`mland_i` through
  readiness and placement into `rd_valid_q`) after several attempts, and the
  scalar unit by 0.7 ps (`kill_i` into the write enable of its register
  file) after four. In the whole block (`make synth`) the load-store unit
  (-499.1 ps), the AGU (-147.3 ps to and -265.8 ps from its registers, its
  write-back data into itself), the DMA (-96.7 ps, `cur_sys_q` into the
  burst length) and the vector MAC (-60.9 ps, EX3 into the accumulator)
  miss. The last three meet in their unit runs, and the whole-block figures
  move with the worst path elsewhere (`syn/units/README.rst`).
- Layouts on the present RTL are missing for the load-store unit (whose last
  layout, before the replay queues, missed setup by 164.7 ps and hold by
  0.9 ps), the issue stage, the scheduler and the vector MAC. `make pnr` as
  one run and `make pnr-gate` were not run on the present RTL.
- The replay bound that the LSU chapter derives for the queues is 14,817
  cycles in the large build (3,708 small), against 154 for the search before
  them, because it lets every entry ahead of every oldest entry and every
  forced grant fall on the entry's own banks. It is far from tight (the
  overload case reaches 70), but it is the only proved-by-argument bound.
- The formal proofs are bounded where the unbounded ones did not finish:
  the load-store unit's tasks at 8 cycles (7 for its books and queues), and
  the scheduler's four-thread task at 12 cycles. The two-thread scheduler
  task and every other job are unbounded. The load-store proofs run at two
  threads of two credits on two banks, and the DMA proof with two active
  channels and single-beat bursts, with every region open, so no DMA
  protection stop is proved. The stamp order of the lane ranks rests on the
  replay bound and is checked only in simulation.
- Synthesis warns that 7-bit indices into the load-store unit's arrays of
  72 entries could pass their end (`gj_lsu_entries.sv`, `gj_lsu_return.sv`,
  `gj_lsu.sv`). No test reaches such an index, but the layout's equivalence
  check refuses a reference with such reads, so the arrays must be padded or
  the reads bounded before the unit is laid out again.
- `make model` runs past its five minutes on a loaded machine, because the
  compile of the generated C is part of the time. The models hold no
  protection or faults, kill only one access of thread 1, and leave out the
  host, the DMA read stream and three of the four return lanes.
- The run-control cases do not step onto a bundle that faults or holds HALT,
  and cannot land a soft reset in the first two cycles of a host halt's
  drain, because two APB writes are at least three cycles apart.
- DMA write bursts of 16 beats, the reset burst length, keep 85.7% of write
  beats busy (84.9% small) against 90%. Longer bursts meet the target, and
  rows shorter than about 14 beats cannot reach it on writes with 8 bursts in
  flight. A channel's reads return in order, so 8-beat inbound rows reach
  68% against a bound of 100%.
- The DMA's `writes` proof took about 1,300 s under a load of about 50,
  close to the 1,800 s limit of a task, and timed out once under that load.
- Two Verilator 5.052 code generation faults are worked around in the
  testbench, as `dv/coverage/README.rst` describes.
