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
  with 16 credits per thread, store-to-load forwarding and four return lanes.
- An eight-channel 2D DMA with up to 16 read and 8 write bursts in flight,
  a host port into both memories, and APB registers for run control, halt,
  single-step, four breakpoints per thread, access to every register of a
  halted thread (vectors, accumulators, control registers and the PC
  included), interrupts, events, eight protection regions per thread,
  semaphores, a barrier and performance counters.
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
make lint test elab formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Every test in `dv/tests/*.list` in the simulator, from random initial state with assertions on |
| `make elab` | Elaboration by the synthesis tool, refusing latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the FIFO, the arbiter, the thread scheduler, the semaphores and barrier, the scoreboard and the DMA's write bursts |
| `make mutants` | The 30-row mutant table of deliberate test bugs, each applied to a copy and run against its test |
| `make coverage` | Verilator line, branch and cover point coverage (not in CI, see known issues) |
| `make model` | Murphi models of the replay protocol (outside CI) |
| `make synth` | Synthesis of the large build to ASAP7 at 400 MHz, with the worst path of every unit (outside CI) |
| `make -f syn/units/units.mk UNIT=...` | Synthesis of one unit with its own constraints (`fetch`, `issue`, `lsu`, `vmac`, `vrf`, `valu`, `ctrl`, `scalar`, `agu`, `dma`, `host`) |
| `make pnr` | Place and route of the units listed below, equivalence of each routed netlist, and a gate-level test of the small build (outside CI) |

`make synth`, the unit runs and `make pnr` need `FLOW_HOME` to point to
OpenROAD-flow-scripts, whose ASAP7 platform supplies the cell libraries and
the RAM macros. The tools that run each step, and their versions, are listed
in `tools/README.rst`. Lint waivers are in `rtl/common/lint_waivers.vlt` or
inline, each with its reason.

The block is far past 40,000 cells, so `make pnr` lays it out unit by unit
from one config and one SDC (`syn/pnr/`): the host port, the scheduler and
the AGU at full size, and the control unit and the front end at the small
build's sizes. The other units are not laid out yet.

## Results

Every figure names the command that measured it. Targets are the
requirements' figures.

| Measure | Target | Result | Measured by |
|---|---|---|---|
| Tests | all pass | 158 of 160 pass; the known issues `kern_smt` and `top_lsu_overload` fail | `make test` |
| Lint, both builds | no warnings | no warnings | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Formal proofs | proved | 17 tasks proved in 425 s: FIFO, arbiter, scheduler at 4 and 2 threads, semaphores and barrier at 2 and 4 threads, scoreboard, DMA write bursts in flight, with their cover tasks | `make formal` |
| Mutants | 30 rows, at most two waived | 30 killed, none waived | `make mutants` |
| Four kernels together over the best alone | at least 1.6 | 1.282 (4.103 against 3.200 operations per cycle) | `kern_smt` in `make test` |
| Issue-stall cycles under random vector traffic and DMA | 0 | 0 | `kern_replay` |
| Longest replay | at most 12 cycles | 5 (top level), 5 to 9 (LSU unit traffic) | `kern_replay`, `lsu_*` |
| Replays within 3 cycles | 99th percentile | 99.4% (top level), 99th percentile 4 to 5 cycles (LSU unit traffic) | `kern_replay`, `lsu_*` |
| DMA beats busy, 20 to 200 cycles latency | at least 90% | 100.0% in, 99.7% out (longest bursts); 98.2% in, 99.3% out with 64-beat bursts; 92.6% in, 59.1% out with 16-beat bursts | `kern_dma`, `dma_perf` |
| Protocol models | no error within 5 minutes | pipeline model: no error, 210,753 states in 599 s run alone; message model: not finished within the limit on a loaded machine, see known issues | `make model` |
| Whole block at 2.5 ns | slack at least 0 | -1,437.8 ps, 401,333 µm² with the RAM macros; per unit below | `make synth` |

Unit synthesis runs are netlist timing before placement, at the ASAP7 slow
corner, with the port budgets in `syn/units/README.rst`, which also gives
the worst path of each run and the attempts made.

| Unit | Worst setup slack at 2.5 ns | Area (µm²) | Measured by |
|---|---|---|---|
| Front end | +13.1 ps | 32,086 | `make -f syn/units/units.mk UNIT=fetch` |
| Issue stage (decode and scheduler) | +139.4 ps | 11,251 | `UNIT=issue` |
| Vector register file | +89.4 ps | 59,154 | `UNIT=vrf` |
| Vector ALU and Gold generator | +30.9 ps | 4,413 | `UNIT=valu` |
| AGU | +33.8 ps | 2,507 | `UNIT=agu` |
| Host port | +110.5 ps | 658 | `UNIT=host` |
| Vector MAC | -14.4 ps | 48,424 | `UNIT=vmac` |
| DMA | -131.4 ps | 11,754 | `UNIT=dma` |
| Control unit | -141.7 ps | 4,635 | `UNIT=ctrl` |
| Scalar unit | -262.9 ps | 11,213 | `UNIT=scalar` |
| Load-store unit | -1,244.2 ps | 217,127 | `UNIT=lsu` |

`make synth` also gives the worst setup slack of every unit's path group
in the whole block, to the group's registers and from them. Many groups
miss by far more than in their own unit runs. The paths that end in them
start at the memory requests of the AGU and pass through the load-store
unit's late outputs, and some paths inside units (the scalar ALU result,
the AGU write-back data, the DMA row counters) are slower in the whole-block
netlist than in the unit runs, which has not been explained.

| Group | Slack to | Slack from | Group | Slack to | Slack from |
|---|---|---|---|---|---|
| `u_fetch` | -283.8 ps | -283.8 ps | `u_vmac` | -1,316.4 ps | -771.2 ps |
| `u_dec` | -916.6 ps | -555.5 ps | `u_valu` | -1,304.0 ps | -871.6 ps |
| `u_sched` | -1,138.2 ps | -415.4 ps | `u_lsu` | -1,437.8 ps | -1,071.5 ps |
| `u_scalar` | -1,078.5 ps | -1,078.5 ps | `u_dma` | -887.5 ps | -887.5 ps |
| `u_agu` | -893.1 ps | -1,437.8 ps | `u_host` | +145.5 ps | -147.1 ps |
| `u_vrf` | -689.0 ps | -64.1 ps | `u_ctrl` | -875.0 ps | -520.2 ps |
| `u_rst_sync` | +2,307.7 ps | +2,107.7 ps | outputs | +358.4 ps | |

Layout results, each from `make pnr-unit PNR_UNIT=...` at 400 MHz with the
slow (WC) and fast (BC) corners. Area is standard cells without fill.

| Unit | Cells | Area (µm²) | Utilization | Setup WC / BC | Hold WC / BC | Router DRC | Routed netlist equal to RTL |
|---|---|---|---|---|---|---|---|
| `host` | 8,566 | 926.5 | 56.9% | +448.8 / +692.0 ps | +42.8 / +19.9 ps | 0 | proved |
| `sched` | 15,929 | 1,647.6 | 32.9% | +90.8 / +145.4 ps | +40.4 / +18.8 ps | 0 | proved |
| `agu` | 29,083 | 3,453.3 | 55.4% | +246.1 / +665.1 ps | +49.5 / +17.9 ps | 0 | proved |
| `ctrl_small` | 22,875 | 2,918.3 | 50.9% | +43.3 / +124.9 ps | +36.4 / +17.9 ps | 0 | proved |
| `fetch_small` | 53,986 | 6,047.1 and 23,774 of macros | 43.2% | +102.6 / +153.0 ps | -78.4 / -41.0 ps | 0 | not proved |

`make pnr-gate` synthesizes the whole small build (742,693 cells), runs the
scalar case on it against the reference model, and starts it from unknown
state to check that every control output is known after reset. It passes.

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
- `top_lsu_overload`: with three threads and both DMA streams hammering one
  bank, a replay waits up to 66 cycles and the LSU's assertion of a 64-cycle
  wait bound fires. Data and traces still match the model. The bound was
  never derived from the arbitration order, so the assertion and the
  specification both need a derived worst case.
- The LSU's own random traffic (every thread on both slots every cycle)
  gives a 99th percentile replay wait of 4 to 5 cycles against 3, after two
  arbiter attempts on the pipelined unit, because a DMA stream at its
  starvation bound takes a bank from a waiting replay.
- DMA write bursts of 16 beats keep only 59% of beats busy. Longer bursts,
  set per channel, meet the target.
- Timing at 400 MHz is not met. The load-store unit is pipelined (bank picks
  a cycle ahead, registered bank inputs, a thread-local order search) but
  still misses, as the table above gives. The vector MAC, the DMA, the
  control unit and the scalar unit miss by 14 to 263 ps after the attempts
  that `syn/units/README.rst` records.
  In the whole block (`make synth`) every unit group but the host port and
  the reset synchronizer misses, by up to 1.4 ns, as the table above gives.
- `make coverage` gives no complete figure. Every unit testbench builds and
  passes in Verilator except the issue testbench, whose build did not finish
  within 30 minutes, and most top-level cases stop in Verilator on the
  decoder's held-bundle assertion, which the simulator does not report and
  which has not been explained. The 90% line and branch target and the cover
  points (`dv/cover/`) are therefore unmeasured over the whole test list,
  and coverage is not in CI.
- The formal proofs do not cover the load-store unit. Of the DMA properties
  only the count of write bursts in flight is proved; the burst limits, the
  read-burst count, the idle rule and the stop after an error did not finish
  within 50 minutes (`dv/formal/dma_open.sby`, outside `make formal`). Their
  concurrent forms pass in the simulator.
- `make pnr` fails on the front end at the small build's sizes, which misses
  hold by 78.4 ps at the slow corner on the reset's removal check after one
  attempt, and its routed netlist was not proved equal. The vector units,
  the register file, the DMA, the scalar unit, decode and the load-store unit
  are not laid out.
- `make model` ran past its five minutes on a loaded machine (472 s, of which
  186 s was the C compile). The pipeline model alone took 599 s. Neither was
  timed on a quiet machine.
