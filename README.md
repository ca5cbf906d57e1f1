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

## Features

Built and tested:

* GF(64) and GF(256) codes of up to 192 (small) or 384 (large) symbols, loaded at run time into four table slots in two banks, with full validation of each image.
* Layered mu-EMS decoding with bubble check nodes (four bubbles, exact duplicate removal, streaming forward-backward network), over two or four row pipelines with a column interlock, so the result equals sequential layered decoding in the table's row order.
* Channel lists by Algorithm 1 in integers with k-fold dmax for HARQ-combined samples, enumerated by flip patterns of the least reliable bits.
* Argmax decisions, per-row syndrome with the run-counter stop rule, max iterations, deadline check before every iteration, final syndrome weight.
* Staircase encoding with shortening, parity puncturing, four redundancy versions and repetition.
* De-rate-matching with saturating HARQ combining and process write-back.
* The bulk descriptor ring with doorbell sequence numbers, the load doorbell and its bank rules, in-order completion records, the coalesced interrupt.
* A 128-bit AXI4 manager with realignment, 4 KB burst splitting, urgent-first writes and AXI errors turned into job errors.

Not built yet (see Known issues): the urgent ring, input-stream jobs and urgent preemption.

## Build and test

The test command is

```
make check
```

which runs `make lint` (Verilator -Wall and slang on each build), `make elab` (Yosys elaboration of each top with no latch, loop, undriven or multiply driven net), `make test` and `make mutants`.
`make test` runs the model's own tests (`make model`), the unit tests (`make unit`), the decoder-core tests (`make core`) and the top-level tests (`make top`) on both builds; CI runs the groups in parallel with `make -j7 check`.
`make mutants` applies the deliberate one-line faults of `dv/mutants/mutants.csv` for the units listed in `dv/mutants/eligible.txt`, each to its own copy of the tree, and fails if one survives its test.
It needs Verilator 5.052, slang, Yosys with read_slang, g++ and Python 3.11 on PATH, and installs the Python packages of `dv/requirements.txt` into `build/venv`.
`make codes` regenerates the code tables in `dv/codes` and prints their iteration costs.
`make synth` and `make pnr` run the OpenROAD flow for ASAP7 from `$FLOW_HOME` unit by unit (`syn/flow.sh TOP BUILD [target]` for one top), because the decoder is far past 40,000 cells.

## Measured results

## Known issues
