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
* The bulk descriptor ring with doorbell sequence numbers, the load doorbell, in-order completion records, the coalesced interrupt.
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

Figures from the tests and flows named beside them, on this repository as committed.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Cycles per iteration, C64[142,71], small build, every list at its cap | 648 | 720 | `make core` |
| Cycles per iteration, C256[106,53], large build | 386 | 450 | `make core` |
| Cycles per iteration, C64[378,197], large build | 828 | 1,000 | `make core` |
| T_row, GF(64) / GF(256) | 18 / 26 | | `make core` |
| L_row, GF(64) row weight 4 | 104 | 110 | `make core` |
| L_row, GF(64) row weight 5 (C64[378,197]) | 112 | 150 (weight 8) | `make core` |
| L_row, GF(256) row weight 4 | 128 | 150 | `make core` |
| END_TS - STOP_TS of the top-level latency test's decodes, small build | 9 to 18 | 64 | `make top` |
| The same, large build (C64[378,197]: 21 to 30) | 8 to 30 | 64 | `make top` |
| irb_ecn (large build) placed and routed at 450 MHz, slow and fast corners | setup slack +754 ps, hold slack +20.7 ps, 0 DRC, 14,772 cells | no negative slack | `make pnr` |
| irb_vnu_front, irb_vnu_back, irb_chan, irb_planner synthesized, before placement | setup slack +662, +1,224, +968, +646 ps | no negative slack | `make synth` |

The iteration costs are also computed by the planner of the code compiler (`make codes`), which gives the same figures.
The costs are exact: every issue cycle of the decoder-core test equals the model's planner.
The synthesis figures come from the flow's timing report after synthesis, with no wires, so they only bound the logic depth.

## Known issues

* Not built: the urgent ring, input-stream jobs, context 1 (urgent decoding), preemption at the next row slot and the row latency rule at a job switch. The input stream stays not ready, which is its specified behaviour while no stream job waits. The rules for the five cases of the second design review (doc/design_review.rst, rows 14 to 18) are in the specifications and their tests are planned, not built.
* Decoding accuracy against the floating-point QSPA reference (`dv/model/irbmodel/qspa.py`) has not been measured to 50 frame errors per point. Screening runs of a few dozen frames put the bit-accurate model about 0.5 dB behind QSPA on C64[142,71] and about 1 dB behind on C256[106,53] at a frame error rate near 3e-2, so the 0.3 dB target is probably missed.
* The urgent start latency (64 cycles) is not measured, because urgent jobs are not built. A bulk job's first row issues 118 cycles after its start on C64[142,71] (planning M + 11 cycles, then START_LAT), so an urgent job must be started at dispatch for its planning to overlap the stream.
* Size: the check node of one large-build pipeline synthesizes to about 475,000 cells (58,000 um2 before placement), and every lane has its own channel generator, so the whole decoder is far past what the flow lays out here. Layout is run unit by unit, and only irb_ecn has been laid out. The full design has not been synthesized.
* Coverage (line, branch and cover points) and the SymbiYosys proofs of the rings and the interlock are not built.
* Mutants: two rows of irb_enc (d1-05, d1-08) survive their test. Both look equivalent by reasoning (a state that only waits on a later done, and a history register that is multiplied by zero), which is not proved, so irb_enc is not yet in `dv/mutants/eligible.txt`. Every other row of the table is eligible and killed.
* irb_core keeps one owed status per context, so a context's status must be taken before its next job finishes. An assertion checks this, and irb_host takes statuses as they come, but the core's start port does not enforce it.
* The bank rules of table loads (a load waits for the earlier jobs on its bank, later jobs on the other bank pass it) are built in irb_host, but no committed test reloads a table while jobs for both banks are queued, a corner case that the requirements name.
* The HARQ process lock of irb_host has no directed test yet (a retransmission queued behind the job that writes its process, design review row 14).
* irb_harq runs one job at a time, so a bulk job with a long transmission delays an urgent job's samples, and GF(64) stream input is taken at 0.75 beats per cycle.
* irb_code parses one image word per cycle, so a load holds its DMA read slots about four times longer than a full-rate client.
* Each ring keeps the sequence numbers of at most 16 unfetched doorbell writes and refuses more (doc/interface.rst, Sequence numbers and table loads).
* irb_enc.sv and irb_harq.sv are 702 and 809 lines including ports and assertions, past the 600-line guide.
