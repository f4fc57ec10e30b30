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
  single-step, four breakpoints per thread, register access to halted
  threads, interrupts, events, eight protection regions per thread,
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
| `make formal` | SymbiYosys proofs of the FIFO, the arbiter and the thread scheduler |
| `make mutants` | The 30-row mutant table of deliberate test bugs, each applied to a copy and run against its test |
| `make coverage` | Verilator line and branch coverage (not in CI, see known issues) |
| `make model` | Murphi models of the replay protocol (outside CI) |
| `make synth` | Synthesis of the large build to ASAP7 at 400 MHz (outside CI) |
| `make -f syn/units/units.mk UNIT=...` | Synthesis of one unit (`fetch`, `issue`, `vmac`, `lsu`) with its own constraints |
| `make pnr` | Place and route, not written |

`make synth` needs `FLOW_HOME` to point to OpenROAD-flow-scripts, whose ASAP7
platform supplies the cell libraries and the RAM macros. The tools that run
each step, and their versions, are listed in `tools/README.rst`. Lint waivers
are in `rtl/common/lint_waivers.vlt` or inline, each with its reason.

## Results

Every figure names the command that measured it. Targets are the
requirements' figures.

| Measure | Target | Result | Measured by |
|---|---|---|---|
| Tests | all pass | 119 of 120 pass, the known issue `kern_smt` fails | `make test` |
| Lint, both builds | no warnings | no warnings | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Formal proofs | proved | 10 jobs proved (FIFO, arbiter, scheduler at 4 and 2 threads) | `make formal` |
| Mutants | 30 rows, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Four kernels together over the best alone | at least 1.6 | 1.282 (4.103 against 3.200 operations per cycle) | `kern_smt` in `make test` |
| Issue-stall cycles under random vector traffic and DMA | 0 | 0 | `kern_replay` |
| Longest replay | at most 12 cycles | 5 (top level), 5 to 9 (LSU unit traffic) | `kern_replay`, `lsu_*` |
| Replays within 3 cycles | 99th percentile | 99.36% (top level), 99th percentile 4 to 5 cycles (LSU unit traffic) | `kern_replay`, `lsu_*` |
| DMA beats busy, 20 to 200 cycles latency | at least 90% | 100.0% in, 99.7% out (longest bursts); 94.0% in, 57.0% out with 16-beat bursts | `kern_dma`, `dma_perf` |
| Protocol models | no error within 5 minutes | both pass (1,059,927 and 210,753 states) | `make model` |
| Front end at 2.5 ns | slack at least 0 | +13.1 ps | `make -f syn/units/units.mk UNIT=fetch` |
| Issue stage at 2.5 ns | slack at least 0 | -95.6 ps | `make -f syn/units/units.mk UNIT=issue` |
| Vector MAC at 2.5 ns | slack at least 0 | +3.8 ps | `make -f syn/units/units.mk UNIT=vmac` |
| Load-store unit at 2.5 ns | slack at least 0 | -3,740.6 ps | `make -f syn/units/units.mk UNIT=lsu` |
| Whole block at 2.5 ns | slack at least 0 | -2,980.7 ps, 397,070 µm² with the RAM macros; worst path in the load-store unit, from its replay state to a bank write enable | `make synth` |

Unit synthesis runs are netlist timing before placement, at the ASAP7 slow
corner, with the port budgets in `syn/units/README.rst`. The issue-stall
counter counts cycles in which a ready bundle was held back for lack of
replay credits, the only way the memory system can stop issue.

## Known issues

Every failing test, missed target and missing feature is listed here with
its reason. `dv/known_issues.txt` holds the failing tests in the form the
test runner reads.

- `kern_smt`: four kernels together issue 1.282 times the best kernel alone,
  under the required 1.6. The kernels' own slot mix bounds the ratio at about
  1.42 on eight slots, because the FIR and the equalizer need V0 and V1, and
  the Gold and butterfly kernels need V2, in nearly every bundle.
- The LSU's own random traffic (every thread on both slots every cycle)
  gives a 99th percentile replay wait of 4 to 5 cycles against 3.
- DMA write bursts of 16 beats keep only 57% of beats busy. Longer bursts,
  set per channel, meet the target.
- Timing at 400 MHz is not met. The load-store unit alone misses by 3.7 ns
  (EX2 arbitration into the bank write enables and addresses, not yet
  pipelined), the issue stage misses by 95.6 ps on the late kill into the IS
  register enables, and the whole block inherits the load-store unit's paths.
  Two attempts were made at each, as `syn/units/README.rst` records.
- `make coverage` gives no complete figure. Several testbenches do not build
  or do not pass under Verilator (the AGU testbench crashes Verilator, the
  issue testbench did not finish building, the DMA and host testbenches fail
  there), so the 90% line and branch target is unmeasured and coverage is not
  in CI.
- `make pnr` (place and route, equivalence of the routed netlist, gate-level
  simulation from unknown state) is not written.
- Register access through APB reaches the scalar, predicate, address and
  modifier registers of a halted thread, not its vector registers,
  accumulators or control registers.
- The formal proofs cover the FIFO, the arbiter and the scheduler. There is
  no proof of the LSU's credit accounting.
