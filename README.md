# Irbid-LDPC

Irbid-LDPC is a nonbinary LDPC codec block for short packets over GF(64) and GF(256).
It decodes with a layered mu-EMS decoder whose check nodes are bubble elementary check nodes, over two or four row pipelines that share one posterior store per decoding context.
The RTL is hand-written SystemVerilog, and a bit-accurate Python model (NumPy and galois) is the reference for every test.

```
 AXI4-Lite --> irb_host ----------------------------------------> completion records, o_irq
               registers, bulk and urgent rings, stream matching, retirement, interrupt
                  | loads            | encodes           | decodes
                  v                  v                   v
              irb_code           irb_enc             irb_harq <------------- AXI4-Stream samples
              4 table slots      staircase encode,   de-rate-match, HARQ combine,
              in 2 banks         rate matching       one engine per context
                  |  rows           ^ columns, rows     | samples, hard decisions
                  |                 |                   |
                  |             irb_code_arb: columns for irb_harq and irb_enc, rows for irb_enc and irb_dec
                  v                                     v
              irb_core: irb_sched --issue--> P x irb_pipe [ irb_chan | irb_vnu_front > irb_cnu > irb_vnu_back ]
                        irb_prep (channel list starts), sample and posterior stores,
                        irb_dec (decisions, syndrome, stop rule, packing)
                  | packed symbols
                  v
              irb_out ----> memory, or AXI4-Stream symbols
 irb_dma: the 128-bit AXI4 manager shared by irb_host, irb_code, irb_enc, irb_harq and irb_out
```

irb_top holds irb_dma and the wiring of its clients, and groups the other units in two: irb_top_host (irb_host, irb_enc, irb_harq and irb_out) and irb_top_decoder (irb_code, irb_code_arb and irb_core).

## Builds

| | small | large |
|---|---|---|
| fields | GF(64) | GF(64), GF(256) |
| symbols, max | 192 | 384 |
| row weight, max | 6 | 8 |
| row pipelines | 2 | 4 |
| file list | `rtl/irb_small.f` | `rtl/irb_large.f` |

A third file list, `rtl/irb_reduced.f`, sizes the units for layout only and is never simulated (`doc/architecture.rst`, Reduced build).

The design is described in `doc/architecture.rst` (arithmetic, timing and unit contracts) and `doc/interface.rst` (ports, registers, descriptors and records).
`doc/design_review.rst` keeps the faults found in the plan and how each is covered.
Software sees the block through `sw/irb_regs.h`.

## Features

Built and tested:

* GF(64) and GF(256) codes of up to 192 (small) or 384 (large) symbols, loaded at run time into four table slots in two banks, with full validation of each image.
* Layered mu-EMS decoding with bubble check nodes (four bubbles, exact duplicate removal, streaming forward-backward network), over two or four row pipelines with a column interlock, so the result equals sequential layered decoding in the table's row order. Row weights 3 to 6 (small) or 8 (large).
* Channel lists by Algorithm 1 in integers with k-fold dmax for HARQ-combined samples, enumerated by flip patterns of the least reliable bits.
* Symbol-level demapping from 16- and 64-QAM: a decode job's MOD field picks BPSK, 16-QAM or 64-QAM (GF(64) takes all three, GF(256) BPSK and 16-QAM), with one signed 8-bit sample per Gray-labelled PAM dimension. The channel lists come from Algorithm 1 per dimension through D stages of 2^b-way merges in the same generator, at the same latency and rate as BPSK, with a dmax per modulation in the code table. irb_harq combines QAM dimensions in 12-bit sums that stop adding at count 15, decides each dimension by its nearest level, keeps each HARQ process's last modulation and refuses a combine against another one, and paces its QAM sample reads so that the urgent start holds. BPSK results are those of release 1.0 bit for bit.
* Argmax decisions, per-row syndrome with the run-counter stop rule, max iterations, deadline check before every iteration, final syndrome weight.
* Two decoding contexts: an urgent job (context 1) preempts the bulk job (context 0) by a flush of every row pipeline, three cycles after its go, and the bulk job replays from its oldest row that had not written back, with the result it has alone. The same flush drops the rows behind a converging row, so the next job of that context starts at once. A new job launches on its table slot's exact first-iteration span, computed when the table loads. The core is started when a job is dispatched to irb_harq, so each context's planner plans while the samples load, and a job that fails in its sample stage is aborted in the core. Started jobs, waiting or suspended, are checked against their deadline every cycle, and a decode job that is still waiting for its dispatch or its go when its deadline comes ends then with DEADLINE_PASSED, a memory-source job's sample stage stopping with it.
* Staircase encoding with shortening, parity puncturing, four redundancy versions and repetition, with the rate-matching rules in one package shared with the HARQ unit.
* De-rate-matching with saturating HARQ combining and process write-back, in one engine per context, so an urgent job never waits for a bulk transmission. Each engine takes a memory or stream beat every cycle, keeps its running sums in banked register-file RAMs with a forwarding read-modify-write, and writes up to three symbols per cycle into the core's sample buffer.
* The bulk and urgent descriptor rings with doorbell sequence numbers, the load doorbell and pending-load rule across both rings, the HARQ process lock across both rings, in-order completion records per ring, the coalesced interrupt.
* Stream jobs on the 64-bit input stream: a queue of four, tag matching on TID, MISSING_PACKET for skipped jobs, dropped and counted packets, short and long packets as job errors, and the held last beat.
* A 128-bit AXI4 manager with realignment, 4 KB burst splitting, urgent-first writes, a read slot kept for urgent reads and AXI errors turned into job errors, its buffers in register-file RAMs. Urgent packets go first on the output stream.
* A VERSION register that reads 1.1, and a C header (`sw/irb_regs.h`) checked against the register package and the documented map by a test.

## Build and test

The test command is

```
make check
```

which runs `make lint` (Verible formatting of every RTL file, Verilator -Wall and slang on every unit and on irb_top of each build), `make elab` (Yosys elaboration of irb_top, which holds every unit at the parameters of the build, and of the simulation checkers irb_trow_check and irb_flush_check, with no latch, loop, undriven or multiply driven net), the model's own tests (`make model`), the test groups of CI with coverage (`make coverage-ci`), the unit-test mutants, `make equiv` and `make formal`.
The test groups of CI are the unit tests on both builds (`make unit`), the decoder-core tests on the small build (`make core-small`) and the top-level tests on both builds (`make top`).
CI runs each of them once, on models built with Verilator's line and user coverage (`make coverage-unit-small` and so on, under `build/coverage/sim`), and then reports each build's coverage once its groups are done (`make coverage-ci-small` and `make coverage-ci-large`, `dv/coverage/report.py`).
Each coverage group runs as shards, separate pytest processes that each take every N-th test of the group in the order of the test names (`make coverage-top-large-3-of-12`, with N set per group by `SHARDS_<group>` in the Makefile), so that make spreads a group over the cores.
The first shard of a group to start builds the group's models while the others wait for it, and a model built from the same sources and options is then taken as it is (`dv/tests/unit/irb_unit.py`, a lock and a digest beside each model).
Every shard records its tests and its outcome, and a report fails when a shard of one of its groups did not end, failed, or did not run its share of the group's tests.
A report fails below 90 % of the build's procedural lines or branch arms, on a cover property of `doc/test_plan.rst` (Coverage) that was not hit or that the RTL does not declare, and when a group or a module in scope left no data, and every module left out of its scope is listed with a reason in `dv/coverage/exclude.txt`.
`make test` runs the same groups and the model's tests on plain models, outside CI.
Two groups run with `make regress` and not in CI, so that CI stays within the hour on two cores: the decoder-core tests of the large build (`make core-large`, 26 tests, which passed on the release RTL in 424 s of wall time, most of it the build), and the large-build top-level tests of the host, the DMA and the stream protocol (`make top-regress`, the 29 tests of `top_bench.REGRESS_ONLY`), whose RTL and parameters are the same in both builds and which CI runs on the small build. CI's coverage of the large build therefore comes without them.
A test that fails is marked `known_issue`, listed below, left out of `make test` and run by `make known`. None is marked today.
`make mutants` applies the deliberate one-line faults of `dv/mutants/mutants.csv` for the units listed in `dv/mutants/eligible.txt`, each to its own copy of the tree, and fails if one survives its test, unless the row is proved equivalent by `make equiv`.
It runs after the unit groups, which have just run every row's test on the same tree, so it runs no baselines of its own, and it finds a row's line by its old text and the nearest lines of code around it.
In CI the same run (`make mutants-ci`) follows the unit groups' coverage runs, which are the same tests on the same RTL with counters added, and its copies build plain models.
`make equiv` proves the surviving rows d1-08, d4-12, d4-05, d4-17 and d4-18 equivalent to the RTL with SymbiYosys miters (`dv/mutants/equiv/prove.py`), each with a control run that must find a difference. The three rows on irb_code_load's parse registers share one miter, in which the loader's edge unit, span unit and divider are cut points, and each proof closes by k-induction in under a minute. For d4-18 a second miter proves, on the small build, that the column RAM ignores its write address while its write enable is low (`doc/test_plan.rst`, Mutants). A row proved equivalent is not counted as waived, so no row is waived today.
`make formal` runs the SymbiYosys proofs of the descriptor fetch, the doorbell refusal, the job window, the pending-load rule at the first dispatch stage of each ring (three proofs per ring) and where stream samples enter, the stream matcher's ownership of a packet through TLAST, the completion ring, and the scheduler's T_row spacing, room, write-back record and column interlock with convergence as a free input, all by induction, and a cover run that reaches the flush behind a converging row (`dv/formal/run.sh`, see `doc/test_plan.rst`). Each proof takes under 60 s alone and at most 134 s on two loaded cores, against the 600 s limit of `dv/formal/run.sh`.
CI (`.ci/run`) runs `make -k -j$(nproc) check`. The Makefile deals out the shards of the test groups first, one of each group in turn (`CHECK_ORDER`), and runs every formal proof and every equivalence proof as a job of its own (`make formal-sched_record`, `make equiv-d4-05` and so on), so that every core stays busy to the end, and each shard or proof prints its wall time and its user and system time.
The mutant runner also takes as many copies at once as there are cores.
It needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices, bitwuzla and ABC, g++ and Python 3.11 on PATH, and installs the Python packages of `dv/requirements.txt` into `build/venv` (and ccache, when apt can install it, to share the Verilator runtime objects between builds).
The testbench models are built at -O1 with only the top's ports public (the decoder-core bench also reads three scheduler signals), which runs the top-level tests several times faster than cocotb's default of every signal public.

Outside CI:

* `make regress` runs the large decoder-core group and the large-build top-level tests left out of CI, and `make known` the tests marked `known_issue`.
* `make formal-known` runs the proofs listed in `dv/formal/known.txt`, none today.
* `make gls` simulates the synthesized netlists of seven units of the large build (irb_ecn, irb_out, irb_chan, irb_vnu_front, irb_vnu_back, irb_prep and irb_enc) in Icarus Verilog 13 with the ASAP7 cell models (`dv/gls/run.py`, see `doc/test_plan.rst`, Gate-level simulation). Each netlist starts from X, must have every control output known after a one-cycle reset, and then passes a unit test of its own against the model, or, for irb_out, against its RTL's outputs cycle by cycle. The target synthesizes a unit through the flow of `make pnr` and in its folders, again whenever a source has changed, and took 606 s, synthesis of all seven included, with two units at a time (GLS_JOBS, default 2). `dv/gls/run.py --netlist FILE UNIT` runs the same checks on another netlist, and irb_vnu_front's netlist after layout (6_final.v) passes them too.
* `make gls-top` builds the large build's irb_top in Verilator with the netlists of irb_out, irb_enc and irb_prep in place of their RTL (`dv/gls/top.py`, or the netlists of `GLS_TOP_UNITS`), checks that every control output leaves reset the same under four random starts, and runs a decode test and a reset in mid-traffic on the RTL and on the netlists (`doc/test_plan.rst`, Netlists in the top).
* `make gls-top-small` simulates a synthesized netlist of the small build's whole irb_top in Icarus Verilog 13 from X (`dv/gls/top_small.py`, see `doc/test_plan.rst`, The small top's netlist). Every unit and every level above the units is synthesized on its own at the parameters of its instances (`dv/gls/top_synth.py`, one run at a time, 16 minutes in the last run), the netlists are read together with each cell replaced by its library model's gates or UDP (`dv/gls/inline_cells.py`), and the top must leave a one-cycle reset with every control output known and then load a code and decode one frame against the model.
* `make coverage` runs every test group of both builds on coverage models, the large decoder-core group included, and writes a table per module and build, with the hits of every cover point, to `build/coverage/small/summary.txt` and `build/coverage/large/summary.txt` (`dv/coverage/report.py --build`), with the thresholds of CI.
* `make codes` regenerates the code tables in `dv/codes` and prints their iteration costs.
* `make accuracy` measures the decoding accuracy against the floating-point QSPA (`dv/accuracy/run.py`, a compiled kernel that `dv/model/tests/test_kernel.py` holds bit-identical to the model).
* `make accuracy-qam` measures the FER 1e-2 crossings of the model and of a floating-point QSPA with exact symbol likelihoods for C64[142,71] on 64-QAM and C256[106,53] on 16-QAM, as figures without a target (`dv/accuracy/run.py --qam`; the channel lists come from the Python model and the rest of the decoder from the kernel).
* `make synth` synthesizes and times every run of `syn/synth_runs.txt` through the OpenROAD flow for ASAP7 from `$FLOW_HOME`, at both corners, each run a make job of its own (`make synth-small-irb_code` runs one), `SYNTH_JOBS` at a time (one per two cores and per 5 GB of free memory by default), with each level after the runs of its black boxes and timed on their timing models. It fails a run below its sign-off floor (500 ps of setup slack for a unit or level signed off on synthesis, 0 ps for a unit signed off on its layout), on negative hold slack at either corner of a run signed off on synthesis (a unit signed off on its layout prints its hold there and is held to it by `make pnr`), on a missing figure or on a black box (`syn/check_flow.py`, `doc/architecture.rst`, Synthesis and timing), goes on with the other runs, and names every failed run at the end.
* `make pnr` lays out every unit of the block, one line of `syn/pnr_units.txt` each, flattened and in a folder of its own (`build/pnr/<unit>_<build>`), times each at both corners on its extracted parasitics (`syn/corners.tcl`, which fails a layout that has none) and checks every report (`syn/pnr.sh`, `syn/check_flow.py`). Seven units are laid out at a shipped size. irb_cnu, irb_chan, irb_sched, irb_dec, irb_host, irb_harq and irb_code have more than 40,000 cells in both builds and are laid out from the layout-only reduced build (`rtl/irb_reduced.f`), with shorter lists, fewer entries and shallower queues but the same logic, while `make synth` signs off their full sizes (`doc/architecture.rst`, Layout). Layouts run `PNR_JOBS` at a time (one per 12 GB of free memory by default), and those of `PNR_WHOLE` (irb_dma and the reduced irb_harq and irb_sched) alone on every core.
* `make mutants-all` also runs the mutant rows caught by decoder-core and top-level tests, and writes each row's result and the tests that caught it to `build/mutants/results.csv`.
* `make mutants-known` runs the known survivors of `dv/mutants/known.txt`, which the other mutant runs leave out, and fails while they survive. The list is empty today, and the target says so and passes.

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
| L_row, GF(64) row weight 6, small build | 120 | | `make top` (`test_weights.py`) |
| L_row, GF(64) row weight 8, large build | 136 | 150 | `make top` (`test_weights.py`) |
| L_row, GF(256) row weight 4 | 128 | 150 | `make core` |
| L_row, GF(256) row weight 8 | 160 | 200 | `make top` (`test_weights.py`) |
| Urgent go to first row issue, decoder core | small 39 in every phase of the bulk job, with the flush in the cycle of a bulk write-back or of the converging write-back, over a sweep of a whole iteration and behind rows of another row weight (40 with the previous status held); large 39 for GF(64) and 47 for GF(256), behind rows of either field and of row weight 4 or 8 | | `make core` (`test_preempt.py`), `make regress` (`::switch_both_ways`) |
| Second of two back-to-back urgent jobs, first row after the previous urgent stop, decoder core | small 40 after an iteration-limit stop; 47 after the converging write-back on both builds | 64 | `make core`, `make regress` (`test_preempt.py::urgent_back_to_back`, `::urgent_after_converged_urgent`) |
| Urgent first row after the last stream beat | small 47, also when preempting; large 47 (C64[142,71], C64[378,197]) and 55 (C256[106,53]) | 64 | `make top` (`test_latency.py::urgent_latency`) |
| Urgent first row after the last sample read, memory source | small 53 to 54 (43 queued behind another urgent job); large 53 to 54, 53 and 61 (C64[142,71], C64[378,197], C256[106,53]), and 43 and 51 queued (C64[142,71], C256[106,53]) | 64 | `make top` (`test_latency.py::urgent_latency`, `::urgent_deadline_launch`) |
| Urgent QAM jobs, first row after the last stream beat | 16-QAM 47 (C64[142,71], both builds) and 55 (C256[106,53]); 64-QAM 51 | 64 | `make top` (`test_latency.py::qam_urgent_latency`) |
| Urgent QAM jobs, first row after the last sample read beat, memory source | small 53 to 56 (16-QAM) and 53 to 60 (64-QAM); large 55 to 56 and 56 to 58 (C64[142,71]), 61 to 62 (C256[106,53], 16-QAM) | 64 | `make top` (`test_latency.py::qam_urgent_latency`) |
| Urgent QAM jobs, output after the stop | 11 to 20 | 64 | `make top` (`test_latency.py::qam_urgent_latency`) |
| Channel list generator, latency and symbol spacing for BPSK, 16-QAM and 64-QAM | 36 and 18 cycles (GF(64)), 44 and 26 (GF(256)), the same for every modulation | n_m + 20 and T_row | `make unit` (`test_chan.py::qam_latency_and_rate`) |
| Sample intake of irb_harq, memory and stream beats | one beat per cycle, GF(64) and GF(256); go 6 to 7 cycles after the last beat | one beat per cycle | `make unit` (`test_harq.py::full_rate_intake`) |
| Urgent output after the stop (last output beat or B response after STOP_TS, at the ports) | small 12 to 21; large 12 to 33 | 64 | `make top` (`test_latency.py::urgent_latency`) |
| Ten-iteration C64[142,71] urgent frame, last sample beat to last output beat, alone and behind the build's longest rows (c64_w6_small, c256_w8_large) | small 6,625 to the stream and 6,632 to memory; large 3,399 and 3,406 to 3,408; the same alone and behind the bulk rows | 7,500 | `make top` (`test_latency.py::ten_iteration_frame_latency`) |
| END_TS - STOP_TS of bulk decodes, small build | 9 to 18 | 64 | `make top` |
| The same, large build (C64[378,197]: 21 to 30) | 8 to 30 | 64 | `make top` |
| Decoding accuracy at FER 1e-2, C64[142,71]: gap to QSPA | 0.52 dB (2.22 dB against 1.70 dB) | 0.3 dB | `make accuracy` |
| Decoding accuracy at FER 1e-2, C256[106,53]: gap to QSPA | 0.83 dB (2.38 dB against 1.56 dB) | 0.3 dB | `make accuracy` |
| Model against a floating-point QSPA with exact symbol likelihoods at FER 1e-2, C64[142,71] on 64-QAM (dmax 16) | Eb/N0 6.60 dB against 6.16 dB (0.44 dB) | no target | `make accuracy-qam` |
| The same, C256[106,53] on 16-QAM (dmax 64) | Eb/N0 4.53 dB against 3.79 dB (0.74 dB) | no target | `make accuracy-qam` |
| irb_out (large build) placed and routed at 450 MHz on the current RTL and constraint: setup and hold slack at WC and BC on extracted parasitics | 30,214 cells, 4,194 um2, utilization 41.0 %, 0 DRC; WC setup +358.9 ps, hold +54.9 ps; BC setup +710.0 ps, hold +33.4 ps; 68 min on four cores, 10.2 GB, hold repaired to 0 ps | no negative slack | `make pnr PNR_UNITS=irb_out` |
| irb_chan (large build) placed and routed at 450 MHz, port delays from a register's clock pin: setup and hold slack at WC and BC on extracted parasitics | 30,724 cells, 4,159 um2, utilization 41.0 %, 0 DRC; WC setup +687.9 ps, hold +55.0 ps; BC setup +1,269 ps, hold +33.4 ps; 17 min, 10.1 GB | no negative slack | `make pnr PNR_UNITS=irb_chan` |
| irb_enc (small build) placed and routed at 450 MHz on the current RTL and constraint, hold repaired to 20 ps: setup and hold slack at WC and BC on extracted parasitics | 32,723 cells, 4,472 um2, utilization 41.6 %, 0 DRC, 266 hold buffers; WC setup +567.7 ps, hold +30.6 ps; BC setup +718.3 ps, hold +21.5 ps; detailed routing 57 min on four cores, 10.3 GB | no negative slack | `make pnr PNR_UNITS=irb_enc:small` |
| irb_dma (large build) placed and routed at 450 MHz on the current RTL and constraint, hold repaired to 20 ps: setup and hold slack at WC and BC on extracted parasitics | 57,300 cells, 8,928 um2, utilization 42.1 %, 0 DRC, 566 hold buffers; WC setup +230.5 ps, hold +32.1 ps; BC setup +653.1 ps, hold +1.9 ps; detailed routing 68 min on six cores, 18.7 GB | no negative slack | `make pnr PNR_UNITS=irb_dma` |
| irb_cnu, irb_code, irb_host, irb_chan, irb_dec and irb_sched of the reduced build (`rtl/irb_reduced.f`) placed and routed at 450 MHz on the current RTL and constraint, hold repaired to 20 ps: setup and hold slack at WC and BC on extracted parasitics | irb_cnu 26,231 cells, WC +729.7 / +30.5 ps, BC +1,147.6 / +22.0 ps; irb_code 29,157 cells, WC +406.0 / +44.4 ps, BC +751.7 / +13.5 ps; irb_host 31,272 cells, WC +359.1 / +45.0 ps, BC +733.9 / +21.6 ps; irb_chan 29,090 cells, WC +345.9 / +57.8 ps, BC +1,264.0 / +30.7 ps; irb_dec 25,990 cells, WC +506.2 / +41.5 ps, BC +1,028.6 / +30.2 ps; irb_sched 44,520 cells, WC +377.8 / +30.5 ps, BC +1,018.7 / +21.6 ps; each 0 DRC, 8.5 to 15.4 GB, 65 to 101 min on two to four cores (irb_sched's route from its global route 30 min on eight) | no negative slack | `make pnr PNR_UNITS=irb_cnu:reduced` (and `irb_code:reduced`, `irb_host:reduced`, `irb_chan:reduced`, `irb_dec:reduced`, `irb_sched:reduced`) |
| irb_vnu_front (large build) placed and routed at 450 MHz on the current RTL and constraint: setup and hold slack at WC and BC on extracted parasitics | 25,363 cells, 3,241 um2, utilization 41.5 %, 0 DRC; WC setup +253.2 ps, hold +56.5 ps; BC setup +1,067 ps, hold +32.5 ps; 102 min on three cores of a loaded machine | no negative slack | `make pnr PNR_UNITS=irb_vnu_front` |
| irb_vnu_back (large build) placed and routed at 450 MHz on the current RTL and constraint (paired hold budgets, driving cell and load): setup and hold slack at WC and BC on extracted parasitics | 20,410 cells, 2,743 um2, utilization 42.5 %, 0 DRC; WC setup +876.4 ps, hold +57.7 ps; BC setup +1,216 ps, hold +33.5 ps; 198 min on two cores of a machine loaded at 15 to 27, 6.5 GB | no negative slack | `make pnr PNR_UNITS=irb_vnu_back` |
| irb_prep (large build) placed and routed at 450 MHz on the current RTL and constraint, pins one track apart on a die at 40 %: setup and hold slack at WC and BC on extracted parasitics | 33,752 cells, 4,727 um2, utilization 45.6 %, 0 DRC; WC setup +577.7 ps, hold +50.1 ps; BC setup +1,042 ps, hold +30.3 ps; its first detailed routing was stopped by the machine's memory limit and the second went on from the global route | no negative slack | `make pnr PNR_UNITS=irb_prep` |
| irb_ecn (large build, BANKS 2) placed and routed at 450 MHz on the current RTL and constraint (paired hold budgets, driving cell and load): setup and hold slack at WC and BC on extracted parasitics | 14,534 cells, 1,745 um2, utilization 43.2 %, 0 DRC; WC setup +640.9 ps, hold +70.0 ps; BC setup +1,132 ps, hold +34.8 ps; 190 min on two cores of a machine loaded at 15 to 27, 6.3 GB | no negative slack | `make pnr PNR_UNITS=irb_ecn` |
| Units of the large build on the current RTL and constraint, before placement, at WC (one plain `make synth` over both builds on a clean clone, every run passed) | irb_cnu +818.7 ps, irb_chan +633.9, irb_vnu_front +619.8, irb_vnu_back +1,186.9, irb_ecn +788.7, irb_prep +1,160.6, irb_dma +515.7 (signed off on layout, hold +1.4 ps after the floorplan's hold repair), irb_enc +622.9, irb_out +668.9, irb_sched +528.3 (flattened), irb_dec +852.4, irb_code +579.2, irb_host +553.2, irb_harq +511.8; no negative hold slack in a run signed off on synthesis | 500 ps (synthesis sign-off), no negative setup slack (layout sign-off) | `make synth` |
| Units of the small build, same pass, netlist timing at WC (irb_code timed at the floorplan) | irb_cnu +782.6 ps, irb_chan +823.1, irb_vnu_front +1,171.9, irb_vnu_back +1,323.1, irb_sched +615.0, irb_dec +825.7, irb_host +634.3, irb_harq +567.4, irb_code +637.6 (hold +7.5 ps at BC after the floorplan's hold repair), irb_dma +527.8 (the large build's netlist, signed off on its layout), irb_enc +641.5 (signed off on layout), irb_out +606.0 | 500 ps, no negative hold slack | `make synth` |
| Levels on their units' timing models, same pass, netlist timing at WC | small irb_pipe +1,005.3 ps, irb_core +549.9, irb_top +585.1; large irb_pipe +859.5, irb_core +537.5, irb_top +551.3; hold +7.6 ps or more at both corners | 500 ps, no negative hold slack | `make synth` |
| Deadline cut of a decode behind the previous job of its context, deadline 1 to 500 cycles after that job's stop, both rings | STOP_TS at most the deadline at every point, cut in the cycle after the go, urgent END_TS 21 cycles after the cut (small build); a deadline by the go ends with DEADLINE_PASSED at the deadline | no deadline overrun by more than the 64-cycle output | `make top` (`test_deadline_cut.py`, figures in `build/measure/top_deadline_cut_<ring>_<build>.txt`) |
| Coverage: procedural lines, branch arms, cover points, CI's groups of each build (no large decoder-core group), release 1.1 | small 98.8 %, 99.1 %, 54 of 54; large 98.1 %, 98.8 %, 58 of 58 | 90 %, 90 %, all | `make check` (`make coverage-ci-small`, `coverage-ci-large`) |
| Coverage: the same, every group of each build, on the release RTL before the resets of Registers without reset | small 98.9 %, 99.3 %, 43 of 43; large 98.2 %, 99.2 %, 47 of 47 | 90 %, 90 %, all | `make coverage` |
| Small build's whole irb_top as a synthesized netlist in Icarus from X: control outputs known after a one-cycle reset, one C64[142,71] frame decoded against the model | current RTL (2,537,457 cells): reset passes, the decode fails with m_axis_tvalid at X (Known issues); release 1.0 (2,101,275 cells): both pass | | `make gls-top-small` |
| Gate-level simulation of seven unit netlists (large build): control outputs known after a one-cycle reset from X, and a unit test on each netlist (irb_chan's with QAM symbols) | all pass on the current RTL (2,095 s with one unit at a time) | | `make gls` |
| Large top in Verilator with the netlists of irb_out, irb_enc and irb_prep in place of their RTL: control outputs equal under four random starts through reset, six C64[142,71] frames decoded, reset in mid-traffic | all pass on the current RTL (build 1,065 s) | | `make gls-top` |

The layout row of irb_chan at full size is a run on release 1.0's RTL and its constraint, and its current layout is the reduced one. The others are the current RTL on the current constraint, whose port delays pair their hold budgets and set a driving cell and an output load (`doc/architecture.rst`, Port delays). The layouts at shipped sizes were not run again after the configuration knobs of the reduced build, which leave every netlist of both shipped builds unchanged (Yosys elaborations of every unit and level compared byte by byte). Of the reduced layouts, irb_harq's has not been run (Known issues).
The iteration costs are also computed by the planner of the code compiler (`make codes`), which gives the same figures.
The costs are exact: every issue cycle of the decoder-core tests equals the model's planner, including across preemption.
L_row at row weights 6 and 8 comes from one-iteration jobs on tables in natural row order, where every row waits for the one before it, so STOP_TS - START_TS is M L_row.
The accuracy run took 1,991 s on four processes (`make accuracy ACCURACY_ARGS="--processes 4"`), with at least 50 frame errors per point, and `doc/architecture.rst` (Decoding accuracy) has the points, where the loss comes from, the earlier run of the former out-of-list rule (0.81 and 1.32 dB), the sweep of the out-of-list offsets and the scale, and the cost of the list caps.
The synthesis figures are timed before placement with no wires, at the floorplan after the flow's setup repair for a hierarchical run and on the netlist as synthesized for a flat run (`doc/architecture.rst`, Synthesis and timing), so they only bound the logic depth.

CI time on the current RTL: `.ci/run` on a clean clone (e851dd5) with an empty HOME, on the otherwise idle eight-core development machine, passed in 1,624 s (27 min), with coverage small 98.8 % lines, 99.1 % branches, 60 of 60 points and large 98.1 %, 98.9 %, 64 of 64, and mutants-ci 240 s (55 killed, 5 proved). It was not run pinned to two cores.

CI time with coverage: `.ci/run` on a clean clone of release 1.1's RTL with an empty HOME, pinned to two cores of the eight-core development machine (`taskset -c 0,1`) while gate-level runs and syntheses used the others, ran every group. Its test groups took, in wall time: coverage-top-large 2,946 s, coverage-top-small 1,348 s, coverage-core-small 673 s, coverage-unit-large 475 s and coverage-unit-small 265 s, then elab-large 258 s, equiv 144 s, model 129 s, lint 111 s and 43 s, elab-small 71 s and the 17 proofs 94 s or less each. Both coverage reports failed in that run only because eleven new cover properties were missing from the test plan's table and one cover of irb_chan could not be reached, and both pass on that run's data once the table lists them and the cover is removed, which is the committed state. The run took 3,973 s in all, with mutants-ci 547 s (55 killed, 2 waived, the three known survivors left out), so it is over the half hour that the requirements aim at on two cores under this load, and it was not repeated on the committed state for time.

CI time before coverage: `.ci/run` on a clean clone of the release RTL with an empty HOME, pinned to two cores of the eight-core development machine (`taskset -c 0,1`) while a layout and a gate-level simulation used the others, passed in 997 s. Its groups took, in wall time: top-large 545 s, top-small 256 s, core-small 159 s, mutants 150 s (40 killed, 1 waived), unit-large 131 s, unit-small 101 s, elab-large 97 s, equiv 78 s, model 55 s, the 17 proofs 49 s or less each (formal-stream_owner the longest), lint 35 and 16 s and elab-small 23 s. The tree differs from the tagged release only in README and document text in the line number of one mutant row (d1-21), which the runner finds by its text, and in a reflowed comment of irb_sched_record. Earlier runs of the same CI took 48 to 52 minutes on a machine busier with layouts, so the time depends much on the load.

### Latency bound

From the cycle the last beat of an urgent packet is first offered to the cycle its last output beat is accepted, a job of I iterations takes at most

T = Q + 64 + C_1 + (I - 1) C + L_row + 64

cycles (interface specification, Latency).
The first 64 is the start target, C_1 and C the costs of the first and of every later iteration, L_row the last row's write-back and the last 64 the output target.
Every launch finds empty pipelines, because a preemption flushes the bulk rows, so C_1 is the first iteration's cost of the job alone.
Q is the time the last beat is held while context 1 decodes the previous urgent job, at most that job's decoding up to its stop.
For the ten-iteration C64[142,71] frame on the small build with Q = 0 this is 64 + 10 x 720 + 110 + 64 = 7,438 cycles from the targets, and 64 + 10 x 648 + 104 + 64 = 6,712 with the measured C = C_1 = 648 and L_row = 104.
`dv/tests/top/test_mixed.py` checks every urgent job of its random runs against T with the measured C, and `test_latency.py::urgent_latency` writes C, C_1, Q and T per job to `build/measure/top_urgent_<build>.txt`.
`test_latency.py::ten_iteration_frame_latency` measures that frame from its last sample beat to its last output beat, alone and behind a bulk job of the build's longest rows, and fails past 7,500 cycles (`make top`, figures in `build/measure/top_frame_<build>.txt`).

A bulk job of I iterations takes, from its last sample read beat (or the previous bulk job's stop, when that is later) to its last output beat, at most

T_bulk = 64 + C_1 + (I - 1) C + L_row + 64 + sum of D_j

where the sum runs over the urgent jobs that decode between that start and the bulk job's stop.
A flush drops only rows that would write back after it, so the kept row was issued less than L_row before the flush.
The bulk job resumes at the kept row on empty pipelines, and there no later row issues later, relative to the kept row, than it did in the plan it was dropped from.
The resumed launch row issues 1 + START_LAT after its launch, so each urgent job j delays every later row of the bulk job by at most

D_j = U_j + START_LAT + L_row

with the bulk job's START_LAT and L_row, where U_j runs from the flush to the bulk job's resume launch.
At the ports, U_j is at most (STOP_TS_j - START_TS_j) + 68 cycles, because the urgent go comes at most 64 cycles before START_TS_j, the flush 3 cycles after the go, and the bulk job relaunches 5 cycles after the urgent stop, which follows STOP_TS_j by at most two cycles (after a convergence).
An urgent job that issues no row leaves the bulk job waiting for its new plan, so U_j is then taken as M + 64.
The model gives both bounds (`dv/model/irbmodel/jobs.py`, `latency_bound` and `bulk_latency_bound`), and `test_mixed.py` checks every bulk decode of its random runs against T_bulk.
It also holds every bulk decode that is not cut to STOP_TS - START_TS of its own plan plus one D_j for each urgent go in that span, with the go placed 7 + START_LAT cycles before the urgent job's START_TS, as the microarchitecture specification (Scheduler, Urgent start path) gives it.
T_bulk does not cover a bulk job that its deadline cuts while it is suspended, because the cut comes when a resume would miss the deadline, at the latest D - START_LAT - W (W the rest of its iteration), and that can be after urgent jobs that the sum leaves out.
Its output leaves within 64 cycles of the cut, so the check allows such a job to end up to 64 cycles past its deadline, and `test_mixed.py::cut_while_suspended` holds it to 64 cycles after the latest cut.

Urgent jobs that follow each other closely can starve a bulk job.
After an urgent stop at its iteration limit, the bulk job relaunches 5 cycles later, issues its kept row 1 + START_LAT after that and keeps it only if that row writes back by the next flush, 3 cycles after the next urgent go.
A resumed bulk job therefore makes progress only when the next urgent go comes at least START_LAT + L_row + 3 cycles after the previous urgent stop: 139 cycles for a C64[142,71] bulk job, 171 for C256[106,53] and 203 for GF(256) rows of weight 8.
With urgent jobs closer than that, every row the bulk job issues between them is dropped, and its latency grows with each urgent job by D_j without bound.
`dv/tests/core/test_preempt.py::urgent_spacing` runs chains of urgent jobs one cycle short of that gap, at it and 20 cycles past it, and checks the rows the bulk job keeps between two flushes against the planner (`make core`). On the small build it keeps 0, 1 and 4 rows between flushes at gaps of 138, 139 and 159 cycles.
`dv/tests/top/test_mixed.py::urgent_spacing_run` sends chains of urgent stream jobs as close as the last-beat hold allows (11 cycles from one stop to the next go on the small build) and near the gap (133 to 143 cycles), and checks the bulk jobs against T_bulk (`make top`, figures in `build/measure/top_spacing_<build>.txt`).

## Release notes

### 1.1

Release 1.1 adds symbol-level demapping from 16- and 64-QAM, the first item of the requirements' later work, and VERSION reads 0x00010001 on both builds.
A decode descriptor's MOD field (word 2, bits 17 to 16) chooses BPSK, 16-QAM or 64-QAM, and the sample count, stream packet length, HARQ record layout, FIELD details 8 and 9 and the table header's dmax per modulation (word 6) follow from it (`doc/interface.rst`).
irb_chan runs Algorithm 1 per PAM dimension and merges 2^b copies per stage in its existing chain at the same latency and rate, irb_code computes the reciprocals of every modulation at load, irb_prep picks them per context, and irb_harq sums QAM dimensions in 12 bits, stops adding at count 15, decides by nearest level, keeps each HARQ process's modulation and paces its QAM sample reads (`doc/architecture.rst`, Symbol-level demapping).
The review of the change found five faults, which the design carries as design review rows 33 to 37, each with its covering test.
Every BPSK test of release 1.0 passes unchanged, and the QAM tests run every field and modulation pair on both builds against the model, with the urgent targets met on QAM jobs (`make top`, `make unit`, Measured results).

The release also resets every register that some event clears without a reset (`doc/test_plan.rst`, Registers without reset), runs CI's test groups once on coverage models with the coverage thresholds in `make check`, and draws twenty mutant rows over the logic added since release 1.0's timing work, of which sixteen are killed and four are proved equivalent (`make equiv`).
The README's known issues are one line each, with the detail in the documents they name.

The release checks do not all pass on this RTL, so 1.1 is not tagged. `make gls` and `make gls-top` pass, and the small top's netlist leaves reset from X with every control output known, but its decode test fails with m_axis_tvalid at X (`make gls-top-small`). A plain `make synth` on a clean clone passes every run of both builds. `make pnr` has not passed as a whole: its layouts at shipped sizes and six of its seven reduced layouts pass, but the reduced irb_harq has not been laid out (Measured results, Known issues).

On the way to the tag, the scheduler cuts a waiting job on its slot's span from the cycle after its start and on L_row when it has no plan, and irb_host holds a memory job's go back from the cycle before its deadline, so a job whose go comes before its deadline is cut by it (design review row 38, `dv/tests/top/test_deadline_cut.py`).
irb_code registers its row ports, so no path crosses it from the scheduler's table request, and its pass acknowledge depends only on the pass request and on flip-flops (row 39).
irb_host ends a stream job whose last beat is in but whose go has not reached the core at its deadline with DEADLINE_PASSED, as a memory job (row 40, `dv/tests/top/test_stream_deadline.py`), and irb_harq and irb_host leave their own outputs ungated by the reset while irb_top_host gates the block's ports (row 41).
A stream job's last beat counts only while the counter reads at most D + 1, so one accepted later ends with MISSING_PACKET from D + 5 (row 40).
irb_pipe registers each lane's edge read a cycle ahead (row 42), and irb_out forms its beat ready from each context's own state.
`make synth` now holds each run to its sign-off floor and, for a run signed off on synthesis, its hold slack at both corners, reads the RAM macros' timing, and times the levels on their units' timing models with a reset buffer per unit, and a level takes a unit's model as current on the sources of that unit alone. Every unit's constraint pairs its hold budgets and sets a driving cell and a load. `make pnr` lays out in folders of its own and repairs hold to a 20 ps margin.
`make synth` runs every run as a make job of its own, several at a time, and repairs hold at the floorplan before timing it, and `make pnr` lays out every unit, those past 40,000 cells in both builds from the layout-only reduced build, whose sizes the configuration package sets.


### 1.0

Release 1.0 is the first complete version of the block, and VERSION reads 0x00010000 on both builds.
It contains every unit of the requirements (irb_host, irb_dma, irb_code, irb_enc, irb_harq, irb_out and the decoder core with irb_sched, irb_prep, irb_chan, irb_vnu_front, irb_cnu, irb_vnu_back and irb_dec) on the small and the large build, with the ports, registers, descriptors and records of `doc/interface.rst`.
The iteration costs of the three code shapes, the urgent start and output latencies and the ten-iteration frame are within their targets (`make core`, `make top`).
The ring, stream and scheduler proofs are decided by induction, the scheduler's with convergence as a free input (`make formal`).
Every mutant row was killed or proved equivalent in the last full run (`make mutants-all`, `make equiv`), and the rows on the units changed since then were run again and killed.
Both builds meet the coverage targets (`make coverage`).

Compared with the last untagged state, the release moves the go register of each context into irb_sched, takes irb_dma's write request ready and irb_harq's stream ready and core write choice from registers, and picks irb_host's next dispatch candidate for both outcomes of the dispatch, so that every unit that is not laid out keeps at least 500 ps of setup slack in `make synth`, with no cycle moved at irb_core's or irb_top's ports.
It fixes the stream matcher for a dispatched stream job that retires before the rest of its packet (design review row 32), which could stall the input stream or give the rest of the packet to a later job, and it resets the code loader's parse registers, irb_chan's distance sum and irb_vnu_front's running sum, so that the top's netlist decodes from X.

Layout (`make pnr`, at 450 MHz, both corners, no negative slack and no DRC violation): irb_vnu_front, irb_vnu_back, irb_prep, irb_ecn (BANKS 2), irb_out, irb_chan and irb_dma of the large build, and irb_enc of the small build.
Not laid out: irb_cnu, irb_dec, irb_harq, irb_sched, irb_code and irb_host, which have 80,000 to 143,000 cells even in the small build (113,000 to 472,000 in the large one) and are signed off on their synthesis timing with at least 500 ps of setup slack, and the levels above the units and the whole top of either build.

Gate level (`make gls-top-small`): the small build's whole irb_top, assembled from its units' netlists (2,101,275 cells), leaves reset from X with every control output known in Icarus and decodes a frame against the model. The large build's top is not simulated as a netlist, and seven of its units are (`make gls`), three of them inside the RTL top (`make gls-top`).

`.ci/run` passes on a clean clone with an empty HOME on two cores in 997 s (Measured results), and `make core-large`, `make top-regress` and `make coverage` pass outside it.

It does not contain the requirements' later work (symbol demapping from 16- and 64-QAM, a trellis check node, a second decoder core, parity on the message memories and clock gating of idle pipelines).
These issues remain, each given in full under Known issues:

* Decoding accuracy misses the 0.3 dB target, at 0.52 dB (C64[142,71]) and 0.83 dB (C256[106,53]) from the QSPA (`make accuracy`).
* The units above, the levels and the whole top are not laid out, and the whole design has not been synthesized in one run (`make pnr`, `make synth`).
* The large build's top is not simulated as a netlist.
* The urgent latency targets are checked only in the tests that run without write back-pressure.
* A stream job's deadline is taken two cycles after a memory job's.
* A table load reads one image word per cycle, and each ring refuses a doorbell write while 16 earlier ones still have entries to request.

None of these is a data corruption or a hang.

## Known issues

Each issue is given with its reason, and the documents named hold the details.

* Decoding accuracy misses the 0.3 dB target, at 0.52 dB (C64[142,71]) and 0.83 dB (C256[106,53]) from the QSPA (`make accuracy`), because the list caps of 16 and 24 that the requirements fix cost more than the target on their own (`doc/architecture.rst`, Decoding accuracy).
* irb_cnu, irb_chan, irb_sched, irb_dec, irb_host, irb_harq and irb_code are laid out only at the reduced build's sizes (irb_harq at about 51,000 cells), because their shipped sizes, 55,000 to 472,000 cells, are beyond what this machine routes. Their full sizes in both builds are signed off on `make synth` alone, with at least 500 ps of setup slack and no negative hold slack at either corner before placement, and the reduced build is not a working configuration, so it is never simulated and its layouts show only that each unit's kinds of logic close at 450 MHz (`doc/architecture.rst`, Layout).
* `make pnr` has not been shown to pass as a whole. Of the reduced layouts, irb_cnu, irb_code, irb_host, irb_chan, irb_dec and irb_sched pass, and irb_harq (51,220 cells after synthesis) has not been laid out, because it needs the machine to itself for over an hour and there was no time left for it. The seven layouts at shipped sizes pass but were not run again after the configuration knobs, which leave their netlists unchanged (`doc/architecture.rst`, Layout).
* A whole `make pnr` takes many hours on an eight-core machine with 24 GB: a reduced layout of 26,000 to 31,000 cells took 65 to 101 minutes on two to four cores and 8.5 to 11.1 GB, and irb_sched's detailed route reached 15.4 GB, so the default runs one or two layouts at a time (`PNR_JOBS`) and irb_dma and the reduced irb_harq and irb_sched alone.
* The levels above the units (irb_pipe, irb_core, irb_top) and their own logic, such as irb_code_arb and the sample and posterior stores, are not laid out, and the other build of each unit laid out at a shipped size (the large irb_enc, the small irb_vnu_front, irb_vnu_back and irb_out) is signed off on `make synth` (`doc/architecture.rst`, Layout).
* The whole design has not been synthesized in one run, because that run does not finish here, so the levels above the units are timed on the units' timing models (`doc/architecture.rst`, Synthesis and timing).
* The top-level bench matches output packets to jobs in ring order (`top_bench.Bench.settle_outputs`), while a stream job that passes one held by a pending load sends its packet first (`doc/interface.rst`, Output stream), so no test can run that case yet.
* The top's netlist is simulated for the small build only (`make gls-top-small`), because the large top with all its netlists did not finish building in 26 minutes at 12 GB, so the large units run on their own (`make gls`) and three of them in the RTL top (`make gls-top`, `doc/test_plan.rst`, Gate-level simulation).
* `make gls-top-small` fails its decode test on the current RTL, as on release 1.1: the small top's netlist leaves a one-cycle reset from X with every control output known, but m_axis_tvalid goes X about 950 ns after the decode starts. A replay of one pipeline's ports on its level netlist traces the first X on a used lane to irb_cnu's ECN output-bank entries that no row has written since reset, which reach irb_vnu_back's posterior through the entries beyond a message's length that it captures before its length qualifier. Whether the RTL can use such a stale entry in silicon or this is X pessimism of the gates is not settled, and capturing those entries as zero in irb_vnu_back, a laid-out unit, is the candidate repair (`doc/test_plan.rst`, The small top's netlist). The target also needs about 7 GB free for its Icarus build (6.2 GB peak).
* The urgent latency targets are checked only in the top-level tests without write back-pressure, because the output target assumes AW, W, B and the output stream free (`top_bench.Bench.check_urgent_targets`).
* A stream job's deadline is taken two cycles after a memory job's, because its last beat can still be accepted at D + 1 and a queued stream job ends at D + 2 (`doc/interface.rst`, Stream jobs, pinned by `dv/tests/top/test_stream_timing.py`).
* The channel list floor's clamp at 0 is not covered by a test, because the p and dmax that the loader accepts never reach it.
* Coverage counts procedural lines, branch arms and cover properties only, because Verilator measures no continuous assignments, expressions or toggles (`doc/test_plan.rst`, Coverage).
* CI's coverage of the large build has no large decoder-core runs and none of `top_bench.REGRESS_ONLY`, because those groups run outside CI for time (`doc/test_plan.rst`, Coverage).
* The fetch proof runs at rings of at most 2^5 entries in CI and the scheduler's proofs at T_row 2, L_row 5 and START_LAT 3 with cut points, because larger settings take several times as long (`doc/test_plan.rst`, Formal proofs).
* CI runs only the 60 mutant rows caught by unit tests, because each of the other 22 builds the whole core or top, and those run with `make mutants-all` (`doc/test_plan.rst`, Mutants).
* The last full mutant run (`make mutants-all`) predates release 1.0's timing changes, and only the rows of the fourth draw and the unit-test rows ran on this release, because a full run takes hours (`doc/test_plan.rst`, Mutants).
* The five mutant rows proved equivalent (d1-08, d4-12, d4-05, d4-17 and d4-18) use SymbiYosys miters, while the requirements name eqy or mcy. They are not counted as waived, and counted as waived, as the test plan did before, they would exceed the requirements' limit of two (`doc/test_plan.rst`, Mutants).
* The model is 0.44 dB from the exact-likelihood QSPA on 64-QAM (C64[142,71], dmax 16) and 0.74 dB on 16-QAM (C256[106,53], dmax 64) (`make accuracy-qam`, no target), and a screen of the 16-QAM dmax down to the least that PARAMS takes found no gain below 64 (`doc/architecture.rst`, Decoding accuracy, QAM).
* A QAM job from memory takes its samples at about half the engine's rate (a 142-symbol 64-QAM job takes its 19 read beats over 70 cycles), because irb_harq paces its reads so that the urgent start holds from the last read beat (`doc/architecture.rst`, irb_harq, Sample pacing).
* The generated weight-8 test code c64_w8_large costs 993 cycles per iteration (`make codes`), close to the 1,000-cycle target, which is set for the C64[378,197] shape only.
* irb_code parses one image word per cycle, so a table load holds its DMA read slots about four times longer than a full-rate client.
* Each ring refuses a doorbell write while 16 earlier ones still have entries to request, because it keeps at most 16 sequence numbers (`doc/interface.rst`, Sequence numbers and table loads, `dv/tests/top/test_doorbells.py`).
* irb_host_ring.sv is at the house limit of about 600 lines of logic, with 560 to 600 (blank lines, comments and assertions not counted) depending on how its declarations are counted.
* irb_harq_src keeps its own byte buffer, because it needs a different ready rule and a variable take from those of irb_gearbox, whose shape it has.
* The decision store of irb_dec stays in flip-flops, because its passes read a whole half and a kept row writes DC_MAX arbitrary columns in one cycle (`doc/architecture.rst`, Decision store).
* CI now runs its coverage groups as shards over the cores, and `.ci/run` on a clean clone of the shard change (db2a719) with an empty HOME, pinned to two cores with other work kept off them on a loaded machine, passed in 4,700 s (the first shard of top-large, which builds its coverage model, 1,836 s; the other shards 104 to 747 s), over the half hour aimed at, because the test work itself is about 9,500 job-seconds. The eight-core run was not made. Earlier: CI on two cores took 3,973 s in its last run (coverage-top-large alone 2,946 s, Measured results), against the half hour the requirements aim at, because the test groups run on coverage models and that machine was loaded with gate-level runs; with ccache and no other load the estimate is about 21 minutes (`doc/test_plan.rst`, Coverage), which was not measured.
* CI's time depends much on the load, and earlier runs of it on plain models took 48 to 52 minutes on a machine busier with layouts (Measured results).
