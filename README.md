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
  vector access over two lines and over the top of memory, replay buffers
  of 8 entries per thread beside 8 for the accesses between IS and EX2
  (16 credits per thread), store-to-load forwarding and four return lanes.
- An eight-channel 2D DMA with up to 16 read and 8 write bursts in flight,
  one AXI ID per write burst slot so that write responses complete in any
  order, per-channel error cause and address registers, and a protection
  check of every line moved by a channel that a thread started.
- A host port into both memories, and APB registers for run control, halt,
  single-step, four breakpoints per thread, access to every register of a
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
| `make formal` | SymbiYosys proofs of the FIFO, the arbiter, the thread scheduler, the semaphores and barrier, the scoreboard, the DMA's bursts in flight with its idle and stop rules, and the load-store unit's credits, entries, order and progress |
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

The block is far past what one layout run can take on the shared machine,
so `make pnr` lays it out unit by unit from one config and one SDC
(`syn/pnr/`, described in `syn/pnr/README.rst`). Every unit is taken at full
size where it routes on this machine. The register file and the load-store
unit are laid out at the small build's sizes, because their full sizes
would need about 12 GB and 25 GB. Decode is laid out joined with the
scheduler as the issue stage.

## Results

Every figure names the command that measured it. Targets are the
requirements' figures.

| Measure | Target | Result | Measured by |
|---|---|---|---|
| Tests | all pass | 249 of 252 pass; the known issues `kern_smt`, `kern_replay_full` and `kern_replay_full_small` fail, and the listed `kern_replay_small` passed with its seed | `make test` |
| Lint, both builds | no warnings | no warnings | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Formal proofs | proved | 30 tasks proved, in 1,907 s with two jobs beside `make test` and `make coverage` in `.ci/run`: FIFO, arbiter, scheduler at 4 and 2 threads, semaphores and barrier at 2 and 4 threads, scoreboard, the DMA in nine layered induction tasks, and the load-store unit's credits and entries, waits, order and progress, with their cover tasks | `make formal` |
| Mutants | 30 rows, at most two waived | 30 killed, none waived | `make mutants` |
| CI command in a clean clone | about 30 minutes on 8 cores, within 90 minutes on 2 | 2,093 s on 8 cores of an otherwise idle machine (lint 57 s, test 942 s, elab 7 s, coverage 897 s, and beside them formal 1,907 s and mutants 122 s); 3,133 s while layout runs kept the load at 14 to 29; 6,038 s confined to 2 cores (`taskset -c 0,1`) while other jobs kept the other six busy, on an earlier commit with 234 tests | `.ci/run` |
| Line and branch coverage | at least 90% each, every cover point hit | line 98.1%, branch 99.1%, 308 of 308 cover points hit; every test passes in Verilator but the four known issues | `make coverage` |
| Four kernels together over the best alone | at least 1.6 | 1.282 (4.104 against 3.200 operations per cycle over 20,015 cycles) | `kern_smt` in `make test` |
| Issue-stall cycles under random vector traffic and DMA | 0 | 0 with random vector addresses on M0 and M1 from all threads and an inbound and an outbound DMA stream at once (22,126 cycles large, both builds); 0 with one inbound stream | `kern_replay_full`, `kern_replay_full_small`, `kern_replay` |
| Longest replay | at most 12 cycles | 7 large and 7 small under the full conditions; 4 with one inbound stream; 5 to 9 (LSU unit traffic); 67 under overload against the derived bound of 154 | `kern_replay_full`, `kern_replay_full_small`, `kern_replay`, `lsu_*`, `top_lsu_overload` |
| Replays within 3 cycles | 99th percentile | not met under the full conditions: 97.1% of replays within 3 cycles (16,699 of 17,204) and a 99th percentile of 4 cycles for the replayed loads in the large build, 95.9% and 5 cycles in the small one; 99.7% with one inbound stream (1,068 of 1,071) with the list's seed, but 97.7% to 99.9% over 18 other seeds, 7 of which miss; in the small build 99.15% (582 of 587) in the simulator and 98.61% in Verilator with the list's seed; 99th percentile 4 to 5 cycles under LSU unit traffic | `kern_replay_full`, `kern_replay_full_small`, `kern_replay`, `kern_replay_small`, `lsu_*` |
| DMA beats busy, 20 to 200 cycles latency | at least 90% | 100.0% in, 99.9% out (longest bursts); at the reset burst length of 16 beats 98.2% in and 85.7% out (large), 100.0% in and 84.9% out (small); table below | `kern_dma`, `dma_perf`, `dma_perf_small` |
| Protocol models | no error within 5 minutes | no error; 164 s for both models with the machine's load at 33 to 39 (message model 601,997 states, pipeline model 88,334) | `make model` |
| Whole block at 2.5 ns | slack at least 0 | -279.4 ps, 403,992 µm² with the RAM macros; per unit below | `make synth` |

`dma_perf` and `dma_perf_small` move rows of one burst each, in each
direction, with 20 to 200 cycles of random memory latency. The bound is the
limit that 16 read and 8 write bursts in flight set for a row of L beats
(16 x L / (L + 110) for reads and 8 x L / (L + 110) for writes, at most
100%), so rows shorter than about 14 beats cannot reach 90% on writes.

| Row length | Read, large | Read, small | Read bound | Write, large | Write, small | Write bound |
|---|---|---|---|---|---|---|
| 4 beats | 36.4% | 36.1% | 56.1% | 26.4% | 26.3% | 28.1% |
| 8 beats | 68.2% | 66.9% | 100% | 50.0% | 50.1% | 54.2% |
| 16 beats | 98.2% | 100.0% | 100% | 85.7% | 84.9% | 100% |
| 64 beats | 100.0% | 100.0% | 100% | 100.0% | 100.0% | 100% |

Unit synthesis runs are netlist timing before placement, at the ASAP7 slow
corner, with the port budgets in `syn/units/README.rst`, which also gives
the worst path of each run and the attempts made.

| Unit | Worst setup slack at 2.5 ns | Area (µm²) | Measured by |
|---|---|---|---|
| Control unit | +49.1 ps | 4,395 | `make -f syn/units/units.mk UNIT=ctrl` |
| Scalar unit | +57.7 ps | 11,244 | `UNIT=scalar` |
| Vector register file | +46.7 ps | 59,697 | `UNIT=vrf` |
| Host port | +117.9 ps | 662 | `UNIT=host` |
| AGU with the protection check | +38.1 ps | 4,031 | `UNIT=agu` |
| Vector ALU and Gold generator | +4.8 ps | 5,031 | `UNIT=valu` |
| Front end with the execute check of a bundle's second line | +55.1 ps | 31,878 | `UNIT=fetch` |
| DMA | -21.9 ps | 13,040 | `UNIT=dma` |
| Issue stage (decode and scheduler) | -53.6 ps | 11,400 | `UNIT=issue` |
| Vector MAC | -157.7 ps | 51,422 | `UNIT=vmac` |
| Load-store unit, split into modules | -600.3 ps | 215,631 | `UNIT=lsu` |

The control unit, vector ALU, DMA, issue stage, vector MAC and front end
were run on the committed RTL with the committed budgets, on a machine
loaded by other runs. The host port, front end and issue stage were run
again after the host port's requests took a budget of 40% of the period at
both ends, and the issue stage gave the same figure. The port budgets now
follow each port's driver, which gives the vector units' scalar operands
and guards the late budget. Under the budgets before that change the vector
MAC's carry-save pipeline met with +111.2 ps. The vector MAC now misses on
its scalar operand into the EX2 rows (`ex1_sb_i` to `ex2_rows_q`). The
front end's worst path is the same one that missed by 275.7 ps on the RTL
before the execute check (`head_q` through the stop-bit scan into the loop
buffer's `queue_count_q`), so most of the change is synthesis arranging
that path differently rather than a shorter path. The host port's request
outputs meet their new budget, and `syn/units/README.rst` gives their
paths. The AGU's figure is from its committed RTL and budgets. The scalar
unit, register file and load-store unit keep their figures from earlier
runs, and the load-store unit's predates the host request budget. The
register file's RTL changed only in sharing one lane-to-port function since
its run.

`make synth` also gives the worst setup slack of every unit's path group in
the whole block, to the group's registers and from them. The run below
measured the committed RTL on a machine loaded by a CI run, in 2,419 s. The
figures of one group move by up to 300 ps between runs whose RTL differs
elsewhere, because synthesis relaxes the whole clock toward the worst path,
and `syn/units/README.rst` lists the attempts made at each group.

| Group | Slack to | Slack from | Group | Slack to | Slack from |
|---|---|---|---|---|---|
| `u_fetch` | +101.6 ps | +101.6 ps | `u_vmac` | -56.4 ps | -56.4 ps |
| `u_dec` | -105.0 ps | -105.0 ps | `u_valu` | +118.4 ps | +118.4 ps |
| `u_sched` | +138.0 ps | +4.0 ps | `u_lsu` | -279.4 ps | -279.4 ps |
| `u_scalar` | +66.5 ps | +66.5 ps | `u_dma` | -262.9 ps | -262.9 ps |
| `u_agu` | -147.2 ps | -257.3 ps | `u_host` | -161.4 ps | +300.8 ps |
| `u_vrf` | +282.1 ps | +882.9 ps | `u_ctrl` | +424.7 ps | +174.9 ps |
| `u_rst_sync` | +2,307.7 ps | +2,107.7 ps | outputs | +498.3 ps | |

Layout results at 400 MHz with the slow (WC) and fast (BC) corners. Cells
are standard cells after layout without fill, and area is their area. The
rows come from two runs of `make pnr` on the shared machine, as the last
column says, and `syn/pnr/README.rst` gives the details. The first run
(`make pnr PNR_JOBS=3 PNR_CORES=2`, all twelve units) passed the front end,
the vector MAC and the register file, and then the disk filled, which
stopped the other units. The second (run A below) laid out those eight units
again on the final RTL and passed every one. The first run's commit differs
from the final one only in the control unit's RTL and in tests, so its
three rows stand for the final RTL. The load-store unit's layout was resumed
by hand from its placement after the disk filled (run B), and its check and
proof were run by hand with the commands of `make pnr-unit`. `make pnr` as
one uninterrupted run of every unit has not passed.

| Unit | Size | Cells | Area (µm²) | Utilization | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Routed netlist equal to RTL | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| `host` | full | 8,538 | 925.0 | 56.2% | +262.6 / +618.9 | +58.6 / +18.8 | 0 | proved | run A |
| `fetch` | full | 94,327 | 10,578.8 + 25,204 macros | 43.7% | +332.2 / +391.4 | +31.7 / +16.1 | 0 | proved | `make pnr PNR_JOBS=3` |
| `issue` | full | 115,557 | 13,083.3 | 46.5% | +239.7 / +611.4 | +89.5 / +15.2 | 0 | proved | run A |
| `sched` | full | 14,616 | 1,542.1 | 31.0% | +290.6 / +628.5 | +55.2 / +15.6 | 0 | proved | run A |
| `scalar` | full | 106,095 | 13,483.1 | 48.2% | +18.7 / +110.2 | +36.7 / +19.2 | 0 | proved | run A |
| `agu` | full | 42,160 | 4,841.1 | 36.7% | +337.1 / +649.2 | +54.6 / +14.8 | 0 | proved | run A |
| `vrf_small` | small | 172,602 | 20,645.0 | 48.5% | +165.6 / +546.2 | +103.3 / +20.8 | 0 | proved | `make pnr PNR_JOBS=3` |
| `vmac` | full | 512,833 | 62,923.6 | 49.0% | +73.6 / +505.4 | +54.5 / +16.1 | 0 | proved | `make pnr PNR_JOBS=3` |
| `valu` | full | 47,538 | 5,584.4 | 28.1% | +51.6 / +125.8 | +66.1 / +11.4 | 0 | proved | run A |
| `lsu_small` | small | 403,657 | 46,063.7 + 44,943 macros | 44.5% | **-164.7** / +183.0 | +58.4 / **-0.9** | 0 | proved | run B |
| `dma` | full | 136,436 | 16,673.7 | 51.2% | +87.4 / +144.0 | +85.8 / +14.7 | 0 | proved | run A |
| `ctrl` | full | 43,426 | 5,500.3 | 50.2% | +322.6 / +735.6 | +55.8 / +16.5 | 0 | proved | run A |

Run A is `make pnr PNR_UNITS="scalar dma issue valu agu ctrl sched host"
PNR_JOBS=2 PNR_CORES=2`, and run B the load-store unit of `make pnr
PNR_JOBS=3`, resumed by hand. The load-store unit misses, as the known
issues below say.

`make pnr-gate`, run at the end of run A on the final RTL, synthesizes the
whole small build (769,932 cells, 170,967.9 µm²), runs the scalar case on
it against the reference model, and starts it from unknown state to check
that every control output is known after reset. It passed: thread 0 halted
after 115 cycles and the register dump matched.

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
- `kern_replay` (random vector traffic of every thread beside one inbound
  DMA stream) passes with the seed of its list line, but not with every
  seed. Of 18 other seeds run one at a time (`dv/run_tests.sh --one` and
  `dv/run_seeds.sh`), 7 failed, with 97.7% to 98.7% of replays within 3
  cycles where 99% are needed, and the share over the 18 spread from 97.7%
  to 99.9%. Its small-build line `kern_replay_small` is listed as a known
  issue: with its seed it gave 99.15% in the simulator and 98.61% in
  Verilator, whose random streams differ, and 2 of 4 other small-build seeds
  missed. It is the
  same limit as the full-condition cases below, met only narrowly with one
  stream. The case prints bins only, so for a failing seed the 99th
  percentile is known only to lie between 4 cycles and the longest wait.
- `kern_replay_full`, `kern_replay_full_small`: under the requirements' full
  conditions (random vector addresses on M0 and M1 from every thread in every
  cycle, an inbound and an outbound DMA stream at once, over 20,000 cycles)
  the replayed loads' 99th percentile wait is 4 cycles in the large build and
  5 in the small one, against 3. There are no issue-stall cycles and the
  longest wait is 7 cycles, both within target. The traffic asks for about
  0.74 of the eight banks' capacity, so queueing delays some replays past
  3 cycles, and the eight banks are fixed. The LSU's own random traffic also
  gives 4 to 5 cycles, because a DMA stream at its starvation bound takes a
  bank from a waiting replay. The wait histogram has three bins (1 to 3,
  4 to 12, 13 and more), so the exact figure comes from the replayed loads'
  loss and landing reports.
- A soft reset that meets a withdrawn control operation (a BARRIER, SEMTAKE,
  SEMGIVE or WAIT withdrawn while the thread drains) is kept and finished
  after the drain, which `credit_kill_reset` checks. By reading the control
  unit, and without tests, these cases remain open, and the control chapter
  does not settle them: a host halt written while the thread runs is lost in
  the same way when a control operation is withdrawn during its drain, a
  soft reset written while the thread stops for an interrupt, a step or a
  host halt is ignored, a soft reset of a halted thread does nothing, and a
  fault or HALT during the drain ends the thread with its own reason.
- The top-level assertion that a thread with nothing in flight holds all 16
  credits fired on planted credit faults in the load-store unit (copies, not
  the product), but not when a testbench copy forced one credit return of
  thread 0 to zero, so it does not catch every lost credit. The credit cases
  (`credit_kill_*`) count the credits in a final round instead. Among the
  top-level tests, only the forwarding credit cases and the credit cases
  kill an access that would have waited in an entry.
- `top_lsu_stream` never fills a thread's replay buffer (at most 2 loads
  wait), so it shows no credit stall while fewer than 8 accesses wait, but
  does not reach the full buffer.
- The replay bound of 154 cycles (81 in the small build) is derived in the
  LSU chapter from proved per-cycle steps, and the simulator checks it with
  an assertion. The direct proof of the bound at the proof's sizes did not
  finish (`dv/formal/lsu_open.sby`, outside `make formal`).
- DMA write bursts of 16 beats, the reset burst length, keep 85.7% of write
  beats busy (84.9% in the small build) against 90%. Longer bursts meet the
  target, and rows shorter than about 14 beats cannot reach it on writes
  with 8 bursts in flight. Read bursts keep the channel as their AXI ID, so
  a channel's reads return in order, and 8-beat inbound rows reach 68%
  against a bound of 100%.
- Timing at 400 MHz is not met. Unit runs miss in the load-store unit
  (-600.3 ps from the M1 request's thread into a new entry's age bits, a run
  from before the host request budget and the later credit return of killed
  accesses, not repeated since), the vector MAC
  (-157.7 ps on its scalar operand), the issue stage (-53.6 ps) and the DMA
  (-21.9 ps on `crw_i` into the descriptor registers). Two attempts at
  re-staging the load-store unit's pick (best -463.8 ps) and two at the
  issue stage's reports (best -18.5 ps) were kept out of the RTL because
  their proofs did not finish, as `syn/units/README.rst` describes. The
  scalar unit's `lane_data_i` still drives about 70 loads after two attempts
  to register it timed worse. In the whole block (`make synth`, worst -279.4
  ps in the load-store unit's pick) the front end, scheduler, scalar unit,
  register file, vector ALU, control unit, outputs and reset synchronizer
  meet, and decode (-105.0 ps, `de_valid_q` into `is_ok_q`), the AGU (-147.2
  ps to and -257.3 ps from its registers, `awb_data_q` of one slot into the
  other's), the vector MAC (-56.4 ps, EX3 into `ex4_data_q`), the DMA
  (-262.9 ps, the row step into `cur_sys_q`) and the host port's AXI request
  input (-161.4 ps) miss. The AGU, the scalar unit and the vector ALU rely
  on synthesis keeping the levels of their prefix adders (`keep`).
- The load-store unit is split into entry, order, pick, grant and agent
  modules, none past 600 lines, with one oldest-first selection for its
  bank, lane-wait and lane-claim picks. The split changes no logic. The
  equivalence checker proved the split unit equal at its ports, from reset,
  to the single-file unit before it, at the LSU proof's reduced sizes and at
  the layout configuration, for requests that name threads 0 and 1. With
  requests of every thread left free the proof gave no answer, because the
  unit before the split read past its entry arrays for a thread the build
  does not have. These proofs were run by hand and are not a make target.
  The replay figures of `kern_replay_full` and `kern_replay_full_small` are
  the same counter for counter on both. The split's unit run missed by
  600.3 ps where the same logic before it missed by 434.5 ps in a run on the
  same day, both on paths from the thread of the M1 request
  (`syn/units/README.rst`).
- CI takes longer than it aims at on two cores. Confined to two cores
  (`taskset -c 0,1`) in a clean clone of an earlier commit with 234 tests,
  `.ci/run` passed in 6,038 s (lint 36 s, test 1,817 s, elab 6 s, formal
  782 s, mutants 136 s, coverage 3,250 s), over the 90 minutes it aims at
  and under the 120-minute stop, while layout and simulation jobs kept the
  machine's other six cores busy. A second two-core run, on a commit with
  244 tests, took 2,947 s for `make test` alone, where the 234 tests of both
  runs took 49% longer in sum, and it was stopped in coverage, so the
  two-core time depends on the rest of the machine's load and was not
  measured on a quiet machine. The present code, with 252 tests, took
  2,093 s on 8 cores of an otherwise idle machine, and was not run on two
  cores.
- Two Verilator 5.052 code generation faults (an unmasked one-bit
  constructor argument and forked locals kept on a shared object) are worked
  around in the testbench, as `dv/coverage/README.rst` describes. Every
  forked task of the top-level testbench was checked for the second one.
- The formal proofs run at reduced sizes: the load-store unit at two threads
  of two credits on two banks, the DMA with two active channels and
  single-beat bursts, with some of its address and data signals left free
  and every region open, so no DMA protection stop is proved. What each
  proof leaves out is in the verification chapter.
- The load-store unit's layout misses at small sizes, after two attempts.
  The best figure is the first attempt's (`make pnr-unit
  PNR_UNIT=lsu_small`, on the RTL before the lane ranks were widened): setup
  -112.5 ps at the slow corner, from `kill_i` to `credit_ret_o` and from
  `host_req_i` to `host_gnt_o`, with hold +1.0 ps at the fast corner. For
  the second, the kill was taken off the credit return (the credit of an
  access killed on arrival now returns a cycle later from a register), the
  host port's requests got a budget of 40% of the period at both ends and
  the grants one of 60%. Those two paths are gone, but the count of new
  accesses that complete in EX2 (`mreq_i` through bank arbitration and the
  lane claims into `credit_ret_o`) now misses by 164.7 ps at the slow
  corner, and one RAM macro's write data misses hold by 0.9 ps at the fast
  corner (run B above). Registering the whole credit return, a cycle later
  for every access, would remove the first path, and was not tried. Every
  other unit passes. `make pnr` as one run has not passed, because the
  disk filled during the first run, and the load-store unit's layout was
  resumed by hand from its placement. A unit's flow under a heavy load can
  also pass its time limit: the scalar unit's first try in that run was
  stopped by its limit of 90 minutes in its last step, at a load of 15 to
  20 on eight cores, and passed in run A.
- `make model` can miss its five minutes on a loaded machine, because the
  compile of the generated C is part of the time (164 s at a load of 33 to
  39, over 300 s at 34 to 48). The models hold no protection, faults or
  kills, and the pipeline model leaves out the DMA read stream and three of
  the four return lanes, as the LSU chapter says.
