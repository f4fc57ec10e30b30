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
| `make elab` | Elaboration by the synthesis tool, refusing latches, loops, undriven and multiply driven nets |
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

The block is far past 40,000 cells, so `make pnr` lays it out unit by unit
from one config and one SDC (`syn/pnr/`, described in `syn/pnr/README.rst`):
the host port, the scheduler, the AGU and the vector ALU at full size, and
the control unit and the front end at the small build's sizes. The scalar
unit, the DMA, decode and the load-store unit are past 40,000 cells even at
the small sizes and are not laid out. The vector MAC and the vector register
file have not been tried.

## Results

Every figure names the command that measured it. Targets are the
requirements' figures.

| Measure | Target | Result | Measured by |
|---|---|---|---|
| Tests | all pass | 211 of 212 pass; the known issue `kern_smt` fails | `make test` |
| Lint, both builds | no warnings | no warnings | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Formal proofs | proved | 30 tasks proved in 291 s: FIFO, arbiter, scheduler at 4 and 2 threads, semaphores and barrier at 2 and 4 threads, scoreboard, the DMA in nine layered induction tasks, and the load-store unit's credits and entries, waits, order and progress, with their cover tasks | `make formal` |
| Mutants | 30 rows, at most two waived | 30 killed, none waived | `make mutants` |
| Line and branch coverage | at least 90% each, every cover point hit | line 98.6%, branch 99.0%, 308 of 308 cover points hit; every test passes in Verilator but the known issue `kern_smt` | `make coverage` |
| Four kernels together over the best alone | at least 1.6 | 1.282 (4.103 against 3.200 operations per cycle) | `kern_smt` in `make test` |
| Issue-stall cycles under random vector traffic and DMA | 0 | 0 | `kern_replay` |
| Longest replay | at most 12 cycles | 5 (top level), 5 to 9 (LSU unit traffic); 67 under overload against the derived bound of 154 | `kern_replay`, `lsu_*`, `top_lsu_overload` |
| Replays within 3 cycles | 99th percentile | 99.5% (top level, 1,073 of 1,078), 99th percentile 4 to 5 cycles (LSU unit traffic) | `kern_replay`, `lsu_*` |
| DMA beats busy, 20 to 200 cycles latency | at least 90% | 100.0% in, 99.6% out (longest bursts); 100.0% in, 99.1% out with 64-beat bursts; 92.6% in, 57.7% out with 16-beat bursts | `kern_dma`, `dma_perf` |
| Protocol models | no error within 5 minutes | not met: the pipeline model ran past its 300 s limit and the message model ran out of time before its check, 439 s for both with the machine's load near 40; see known issues | `make model` |
| Whole block at 2.5 ns | slack at least 0 | -395.0 ps, 399,829 µm² with the RAM macros; per unit below | `make synth` |

Unit synthesis runs are netlist timing before placement, at the ASAP7 slow
corner, with the port budgets in `syn/units/README.rst`, which also gives
the worst path of each run and the attempts made.

| Unit | Worst setup slack at 2.5 ns | Area (µm²) | Measured by |
|---|---|---|---|
| Control unit | +98.8 ps | 4,617 | `make -f syn/units/units.mk UNIT=ctrl` |
| Scalar unit | +57.7 ps | 11,244 | `UNIT=scalar` |
| Vector register file | +46.7 ps | 59,697 | `UNIT=vrf` |
| Host port | +110.5 ps | 658 | `UNIT=host` |
| AGU with the protection check | -6.3 ps | 3,533 | `UNIT=agu` |
| Vector ALU and Gold generator | -56.4 ps | 4,674 | `UNIT=valu` |
| Issue stage (decode and scheduler) | -72.1 ps | 11,431 | `UNIT=issue` |
| DMA | -118.1 ps | 11,673 | `UNIT=dma` |
| Front end | -190.4 ps | 31,913 | `UNIT=fetch` |
| Vector MAC | -276.8 ps | 48,512 | `UNIT=vmac` |
| Load-store unit | -519.4 ps | 216,100 | `UNIT=lsu` |

The vector units now take their operands at 1.0 ns, the budget that the
register file's EX1 select leaves, where they took them at 0.5 ns before,
and the vector MAC's EX1 byte products miss under it. The issue stage takes
the load-store unit's loss and landing reports at the early budget, now
that both leave registers. The load-store unit's figure is from its RTL
before this round's credit, report and pick changes, because both later
runs of it were stopped on a machine without memory to spare. The host
port's and front end's figures are from runs on their current RTL.

`make synth` also gives the worst setup slack of every unit's path group in
the whole block, to the group's registers and from them. The run below
measured the committed RTL before the scalar unit's and the AGU's adders
became one shared module (`gj_prefix_add`), a change of module names only.
Two attempts have now been made at each group, and `syn/units/README.rst`
lists the paths that still miss. The figures of one group move by up to
300 ps between runs whose RTL differs elsewhere, because synthesis relaxes
the whole clock toward the worst path.

| Group | Slack to | Slack from | Group | Slack to | Slack from |
|---|---|---|---|---|---|
| `u_fetch` | +219.2 ps | +219.2 ps | `u_vmac` | -165.6 ps | -165.6 ps |
| `u_dec` | -62.1 ps | +66.9 ps | `u_valu` | +125.8 ps | +125.8 ps |
| `u_sched` | -25.8 ps | +90.9 ps | `u_lsu` | -395.0 ps | -395.0 ps |
| `u_scalar` | +74.4 ps | +74.4 ps | `u_dma` | -114.5 ps | -114.5 ps |
| `u_agu` | -251.5 ps | -342.4 ps | `u_host` | +66.0 ps | +217.8 ps |
| `u_vrf` | +247.5 ps | +425.7 ps | `u_ctrl` | +256.7 ps | +157.3 ps |
| `u_rst_sync` | +2,307.7 ps | +2,107.7 ps | outputs | +507.8 ps | |

Layout results, each from `make pnr-unit PNR_UNIT=...` at 400 MHz with the
slow (WC) and fast (BC) corners. Cells are standard cells after layout
without fill, and area is their area. The AGU, control unit, front end and
vector ALU were laid out on their RTL before the last two rounds of timing
changes and have not been laid out again since.

| Unit | Cells | Area (µm²) | Utilization | Setup WC / BC | Hold WC / BC | Router DRC | Routed netlist equal to RTL |
|---|---|---|---|---|---|---|---|
| `host` | 8,564 | 926.3 | 56.9% | +448.2 / +691.6 ps | +40.8 / +20.0 ps | 0 | proved, x as any value |
| `sched` | 15,503 | 1,617.2 | 32.5% | +301.1 / +688.3 ps | +42.4 / +19.5 ps | 0 | proved |
| `agu` | 28,851 | 3,457.2 | 55.1% | +176.2 / +629.5 ps | +51.6 / +17.8 ps | 0 | proved |
| `ctrl_small` | 23,883 | 3,061.7 | 50.5% | +53.6 / +129.4 ps | +33.2 / +15.3 ps | 0 | proved, x as any value |
| `fetch_small` | 53,975 | 6,011.4 and 23,774 of macros | 43.2% | +103.4 / +153.5 ps | +3.4 / -13.1 ps | 0 | proved, x as any value |
| `valu` | 44,133 | 5,176.7 | 29.3% | +59.5 / +132.4 ps | +44.2 / +19.2 ps | 0 | proved |

`make pnr-gate` synthesizes the whole small build (742,693 cells), runs the
scalar case on it against the reference model, and starts it from unknown
state to check that every control output is known after reset. It passed on
an earlier RTL and has not been run again since the timing changes.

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
- The LSU's own random traffic (every thread on both slots every cycle)
  gives a 99th percentile replay wait of 4 to 5 cycles against 3, after two
  arbiter attempts on the pipelined unit, because a DMA stream at its
  starvation bound takes a bank from a waiting replay. A replay can also
  lose one bank cycle after its EX2 when a killed access of another thread
  holds the bank's pick (found by the progress proof, described in
  `dv/formal/README.rst`); the replay bound counts it.
- The replay bound of 154 cycles (81 in the small build) is derived in the
  LSU chapter from proved per-cycle steps, and the simulator checks it with
  an assertion. The direct proof of the bound at the proof's sizes did not
  finish (`dv/formal/lsu_open.sby`, outside `make formal`).
- DMA write bursts of 16 beats keep only 57.7% of beats busy. Longer bursts,
  set per channel, meet the target.
- Timing at 400 MHz is not met. In the whole block (`make synth`) the front
  end, scalar unit, register file, vector ALU, host port, control unit,
  outputs and reset synchronizer meet after two attempts aimed at the
  groups, and five groups besides the load-store unit still miss: the AGU's
  write bypass through its immediate adder (-251.5 ps), the vector MAC's EX2
  pairing (-165.6 ps), the DMA's descriptor extent products (-114.5 ps),
  decode's IS register from the landing report (-62.1 ps) and the
  scheduler's credits from the AGU's memory requests (-25.8 ps). They are
  listed as misses in `syn/units/README.rst` with their unit runs. The
  load-store unit misses by 395.0 ps in the block on its bank pick. Seven
  unit runs miss, by 6.3 ps (AGU) to 519.4 ps (load-store unit), the vector
  units under an operand budget that is now that of the register file's EX1
  select. The AGU and the scalar unit rely on synthesis keeping the levels
  of their prefix adders (`keep`).
- CI takes longer than the half hour it aims at. The CI command took 2,846 s
  in a clean clone on an 8-core machine, 1,376 s of it in `make coverage`,
  which builds the top-level testbench twice in Verilator (about 10 minutes
  each, side by side, mostly the C++
  compile of the testbench's case tasks, which Verilator turns into one
  large coroutine). Two
  Verilator 5.052 code generation faults (an unmasked one-bit constructor
  argument and forked locals kept on a shared object) are worked around in
  the testbench, as `dv/coverage/README.rst` describes, and other forked
  tasks of the testbench may meet the second one.
- The formal proofs run at reduced sizes: the load-store unit at two threads
  of two credits on two banks, the DMA with two active channels and
  single-beat bursts, with some of its address and data signals left free.
  What each proof leaves out is in the verification chapter.
- `make pnr` fails on the front end at the small build's sizes, which misses
  hold at the fast corner by 13.1 ps after two attempts, on a register's own
  enable loop where the 50 ps of clock uncertainty exceeds the path delay.
  The equivalence proofs of the host port, control unit and front end take
  an x value of the RTL (such as the read past the end of a three-entry
  queue) as any value. The scalar unit, DMA, decode and load-store unit are
  past 40,000 cells even at the small sizes and are not laid out, and the
  vector MAC and register file have not been tried.
- `make model` fails: the pipeline model ran past its five minutes
  (439 s for both models with the machine's load near 40), and the message
  model ran out of time before its check began. The pipeline model also
  still returns a freed entry's credit in the cycle it is freed, where the
  load-store unit now returns it one cycle later. The models hold no
  protection, faults or kills, so the move of the protection check to the
  AGU changes nothing they model.
