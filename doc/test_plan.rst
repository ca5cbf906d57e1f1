Irbid-LDPC test plan
====================

Every test is self-checking and runs on fixed seeds on both builds, with the RTL's concurrent assertions on (Verilator ``--assert``).
Expected values come from the bit-accurate model in ``dv/model`` or from galois, never from the design.
The model and the tests are written from the specifications (``doc/architecture.rst`` and ``doc/interface.rst``) without reading the RTL.

Levels
------

=====================  ==========================  =====================================================================
Level                  Where                       What it checks
=====================  ==========================  =====================================================================
Model                  ``dv/model/tests``          The model against brute force and galois: channel lists against
                                                   sorting all q patterns, ECNs against merging the four bubble lines,
                                                   the check node against exact max-sum where the list rules make it
                                                   exact, encoding against a field-matrix solve, rate matching round
                                                   trips, the planner on hand-worked cases, the code tables and the
                                                   QSPA reference on small cases
Unit                   ``dv/tests/unit``           The hardest units and the periphery units, each against the model
Decoder core           ``dv/tests/core``           Whole jobs through ``irb_core`` against the model, issue cycles
                                                   against the planner, and the iteration-cost measurement
Top level              ``dv/tests/top``            Jobs through the registers, rings and AXI ports of ``irb_top``
Mutants                ``dv/mutants``              Deliberate one-line faults on copies of the tree, each to be caught
                                                   by its unit's test
=====================  ==========================  =====================================================================

Unit tests
----------

==================  ===========================================================================================
Unit                Cases
==================  ===========================================================================================
irb_gf_mul          GF(64) exhaustive and GF(256) random against galois, field switching
irb_chan            Random sums and counts, ties in magnitude, saturated sums, counts 0 to 15, punctured and
                    shortened symbols, against the model and against sorting all q values
irb_ecn             Random, streamed and adversarial lists, duplicates in one bubble round, short, one-entry and
                    all-equal lists, reset in mid-row, the scaled variant
irb_cnu             Every row weight from 3 to DC_MAX under every dc_max, back-to-back rows, exact latency
irb_vnu_front/back  Random posteriors and messages, empty old messages, one-entry lists from the mu rule,
                    all-equal lists, exact latency, back-to-back edges
irb_sched           Issue cycles equal to the planner for the three codes in their orders and in shuffled
                    orders, the interlock, row binding, first-touch bits, deadline at, before and after W_t,
                    convergence stop, zero-iteration jobs, reset in mid-job
irb_dma             Every client port, unaligned buffers, 4 KB boundaries, outstanding-read limits, urgent-first
                    writes, SLVERR and DECERR, idle indication, reset in mid-traffic
irb_code            Loads of the committed images, every validation sub-code, read errors, reads of one slot
                    while another loads, reset in mid-load
irb_enc             Every code with shortening, puncturing, each redundancy version and repetition, codewords
                    checked by galois, error cases, reset in mid-job
irb_harq            Jobs from memory and the stream, with and without combining and write-back, saturation,
                    error cases, reset in mid-job
==================  ===========================================================================================

Decoder core and top level
--------------------------

The decoder-core test decodes frames of every code of each build over AWGN at several SNRs, chosen so that some frames converge within three iterations, some later and some stop at max iterations with a nonzero syndrome.
Hard decisions, iterations, converged, syndrome weight and rows kept equal the model's.
It also runs two jobs back to back in one context with the second job's samples loaded while the first decodes, and it measures T_row, L_row and the cycles per iteration with every list at its cap.

The top-level test loads the committed tables and corrupted images, runs encode jobs with every rate-matching option, decode jobs from the bulk ring with output to memory and to the stream, AXI error responses on each client, a full completion ring, reset in mid-traffic with an access in the first cycle after reset, and the output latency after the stop.

Planned
-------

These cases wait for features that are not built yet.
Each covers a row of ``doc/design_review.rst``.

* Urgent preemption at every phase of a bulk job, start latency against 64 cycles.
* Two urgent stream jobs back to back, the second packet during the first job's first iteration, and its last beat held.
* A missing stream packet ending the skipped jobs with MISSING_PACKET.
* A suspended bulk job whose deadline passes during a long urgent job.
* A retransmission queued behind the job that writes its HARQ process, in both rings.
* A table load posted behind 30 bulk decodes with an urgent job on the same bank.
* A table reloaded while bulk jobs for both banks are queued, each job checked against the table its sequence number gives (this one needs no urgent ring).
* Preemption of a bulk job a few rows short of converging.
* A GF(64) urgent job started behind GF(256) bulk rows of larger L_row.

Cover points
------------

Line, branch and functional coverage are not collected yet.
The cover points the tests aim at are the corner cases of the requirements: mu above every entry but the maximum, all-equal channel lists on punctured symbols, duplicate symbols in one bubble round, a deadline expiring just as an iteration would start, and a table reloaded while jobs for both banks are queued.
