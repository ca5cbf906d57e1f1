# Irbid-LDPC

Irbid-LDPC is a nonbinary LDPC codec block for short packets over GF(64) and GF(256).
It decodes with a layered mu-EMS decoder whose check nodes are bubble elementary check nodes, over two or four row pipelines that share one posterior store per decoding context.
The RTL is hand-written SystemVerilog, and a bit-accurate Python model (NumPy and galois) is the reference for every test.

```
 AXI4-Lite --> irb_host <------------------ completion records -------------------+
 IRQ <-------- rings, registers, interrupt                                        |
                  | jobs in ring order                                            |
      +-----------+-------------+-------------+                                   |
      v           v             v             v                                   |
  irb_code     irb_enc       irb_harq <-- AXI4-Stream samples                     |
  4 table      encode,       de-rate-match,                                       |
  slots        rate match    combine                                              |
      | rows                    | sample buffers                                  |
      v                         v                                                 |
  irb_sched --issue--> P x [ irb_chan | irb_vnu_front > irb_cnu > irb_vnu_back ] --> irb_dec --> packed symbols
  interlock, planner         posterior banks, edge RAMs, extrinsic rings            decisions,
                                                                                    syndrome, stop
  irb_dma: one 128-bit AXI4 manager shared by irb_host, irb_code, irb_enc, irb_harq and irb_dec
```

## Builds

| | small | large |
|---|---|---|
| fields | GF(64) | GF(64), GF(256) |
| symbols, max | 192 | 384 |
| row weight, max | 6 | 8 |
| row pipelines | 2 | 4 |
| file list | `rtl/irb_small.f` | `rtl/irb_large.f` |

The design is described in `doc/architecture.rst` (arithmetic, timing and unit contracts) and `doc/interface.rst` (ports, registers, descriptors and records).
`doc/design_review.rst` keeps the faults found in the plan and how each is covered.
Software sees the block through `sw/irb_regs.h`.

## Build and test

The test command is

```
make check
```

which runs `make lint` (Verilator -Wall and slang on each build), `make elab` (Yosys elaboration of each top with no latch, loop, undriven or multiply driven net) and `make test` (the model's own tests and the RTL unit tests on both builds).
It needs Verilator 5.052, slang, Yosys with read_slang, g++ and Python 3.11 on PATH, and installs the Python packages of `dv/requirements.txt` into `build/venv`.
`make codes` regenerates the code tables in `dv/codes` and prints their iteration costs.
`syn/flow.sh TOP BUILD [target]` runs the OpenROAD flow for ASAP7 on one top from `$FLOW_HOME`.

## Measured results

## Known issues
