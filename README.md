# Gwangju-DSP

Gwangju-DSP is a four-thread, eight-slot VLIW vector DSP for 5G and 6G baseband
processing, written in SystemVerilog. Each cycle the thread scheduler merges
whole bundles from several threads into disjoint slots. Vector loads and stores
go to an eight-bank data memory, and an access that loses a bank is replayed
without stopping issue.

## Block diagram

To be added.

## Features

To be added.

## Builds

| Build | Threads | Vector width | Data memory | DMA AXI4 data | Top |
|---|---|---|---|---|---|
| Large | 4 | 512 bits | 256 KiB | 512 bits | `gj_dsp` (`rtl/gj_large.f`) |
| Small | 2 | 256 bits | 128 KiB | 256 bits | `gj_dsp_small` (`rtl/gj_small.f`) |

## Getting started

Run every command from the repository root. The checks that CI runs are:

```
make lint test elab
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, after the common files alone (`make lint-common`) |
| `make test` | Every test in `dv/tests/*.list` in the simulator, from random initial state with assertions on |
| `make elab` | Elaboration by the synthesis tool, refusing latches, loops, undriven and multiply driven nets |
| `make synth` | Synthesis of the large build to ASAP7 at 400 MHz, reports in `build/synth/` |
| `make pnr` | Place and route, not written yet |
| `make model` | Murphi models of the replay protocol |
| `make clean` | Removes `build/` |

`make synth` needs `FLOW_HOME` to point to OpenROAD-flow-scripts, whose ASAP7
platform supplies the cell libraries and the RAM macros. The tools that run
each step, and their versions, are listed in `tools/README.rst`.

Lint waivers are in `rtl/common/lint_waivers.vlt` or inline, each with its
reason. A test that fails after honest work stays in its list and is named in
`dv/known_issues.txt` with a reason.

## Results

To be added. Every figure will name the make target that measured it.
