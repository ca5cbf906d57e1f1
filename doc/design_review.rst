Irbid-LDPC design review
========================

Before design work began, the plan was checked by working concrete cases through it step by step: operations that meet on the same state, full queues, errors and resets in mid-operation, and a recomputation of its budgets.
Each row below is a case that failed against the plan as first written, with the fix that the plan or the specification now carries.
Rows 1 to 13 were fixed in the plan, and rows 14 to 18 came from a second pass over the fixed plan and are settled in the interface specification (``doc/interface.rst``).
Rows 19 to 26 came from a review of the specification of the two decoding contexts, the per-context HARQ engines, the urgent ring and the stream matching, done from the documents alone.
Row 19 needed no change, and rows 20 to 26 are applied.
Rows 27 to 31 (F1 to F5) came from a review of the preemption by pipeline flush and replay (microarchitecture specification, Scheduler, Flush), which replaces the fix of row 17 and completes row 24 for a previous job that converged, and they are applied.
Row 32 was found by a proof of the stream matching written after release testing, not by a review of the plan, and it is applied.
Rows 33 to 37 (Q1 to Q5) came from a review of the symbol-level demapping from 16- and 64-QAM (microarchitecture specification, Symbol-level demapping), done from the requirements and the plan before the change was designed, and they are applied.
Rows 38 and 39 were found after release testing, row 38 by a top-level probe of the deadline rule and row 39 by joining the port budgets of neighbouring units' synthesis runs, and they are applied.
Row 40 was found by reading the stream rules of the interface specification against its Latency rule, and row 41 by the first ``make synth`` pass with a driving cell on every input, and both are applied.
Row 42 was found by ``make synth`` of the large build's irb_pipe level, and it is applied.

A covering test is named with the make target that runs it. None of them is marked as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Rows went to pipeline (global row count mod P), while a row's old check messages stay in one pipeline's edge memory. All three codes have M mod P = 1 (71 on 2, 53 on 4, 181 on 4), so row 0 moves to another pipeline in iteration 2 and reads another row's messages.
     - high
     - Row i of a job is bound to pipeline (i + o) mod P for the whole job, with o fixed at the job's start. The issue bound becomes ceil(M/P) T_row, that is 648, 364 and 828 cycles.
     - ``dv/tests/top/test_decode.py::three_codes_three_iterations`` and ``dv/tests/core/test_core.py::frames`` on both builds, matched to the model (``make top``, ``make core``)
   * - 2
     - A bulk job stops at max iterations and the next one starts on its drain, writing its channel hard decisions into the decision store that the first job's syndrome pass and packing still read. The first job reports the second's decisions and a wrong weight. Two urgent jobs fail the same way.
     - high
     - The decision store and its information copy are double-buffered in each context.
     - ``dv/tests/top/test_decode.py::back_to_back_max_iter`` and ``dv/tests/core/test_core.py::back_to_back`` in context 0, the first job ending with a nonzero syndrome (``make top``, ``make core``). In context 1, ``dv/tests/core/test_preempt.py::urgent_back_to_back`` and ``dv/tests/top/test_stream.py::second_packet_during_first_iteration`` check the decisions of both jobs (``make core``, ``make top``)
   * - 3
     - An urgent frame's last sample arrives just after a bulk iteration starts. Waiting for the bulk iteration boundary (648 to 1,000 cycles) breaks the 64-cycle start and the ten-iteration bound.
     - high
     - The urgent job preempts at the next row slot. The bulk job resumes at its next row with an identical result.
     - ``dv/tests/core/test_preempt.py::phases`` (``make core``), arrival during loading, mid-iteration, around an iteration boundary, drain and packing, with the bulk result against the model and the start against 64 cycles; ``dv/tests/top/test_preempt.py::urgent_every_phase`` at the ports, with the urgent start and output each within 64 cycles (``make top``)
   * - 4
     - While urgent job U1 is in its first iteration, U2's packet is accepted into context 1's only sample buffer, and U1's first-touch lists are built from U2's samples.
     - high
     - The sample buffer is double-buffered in each context.
     - ``dv/tests/core/test_preempt.py::urgent_back_to_back`` (``make core``, ``make regress``) and ``dv/tests/top/test_stream.py::second_packet_during_first_iteration`` (``make top``)
   * - 5
     - A suspended bulk job with a deadline 1,000 cycles ahead waits behind a 7,300-cycle urgent job and is found cut only when it resumes, 6,300 cycles late.
     - high
     - Waiting and suspended jobs are checked every cycle and stop when the rest of their iteration no longer fits. irb_dec packs and runs the syndrome pass of one context while the other decodes.
     - ``dv/tests/core/test_preempt.py::suspended_deadline`` and ``::deadline_points`` (``make core``); ``dv/tests/top/test_deadline.py::suspended_job_deadline`` at the ports (``make top``)
   * - 6
     - A 384-beat bulk HARQ write-back sits ahead of an urgent job's decisions on the single write queue, and the urgent output leaves hundreds of cycles after its stop. A bulk packet on the output stream does the same.
     - high
     - Urgent and bulk write queues, urgent first at every burst boundary, a burst's address issued only with all its data ready, one read slot kept for urgent reads, and urgent packets first on the output stream.
     - ``dv/tests/top/test_preempt.py::urgent_output_during_bulk_writes``, memory and stream, with the urgent start and the output after the stop each within 64 cycles (``make top``)
   * - 7
     - A bulk job has 65 of its 71 rows satisfied when an urgent job starts. A shared run counter lets the urgent job's first 6 rows complete the run and report converged with a nonzero syndrome, and clearing it instead makes the bulk result depend on timing.
     - high
     - Run length, change flag and row position are kept per context.
     - ``dv/tests/core/test_preempt.py::near_convergence`` for 0, 3, 5, 8, M/2 and M rows short (``make core``); ``dv/tests/top/test_preempt.py::preempt_near_convergence`` at the ports (``make top``)
   * - 8
     - A table load and an urgent job are both pending on bank 0, and which table the job uses depends on when the previous urgent job ends. Steady urgent traffic on bank 0 also starves the load, and bulk jobs on bank 1 wait behind it.
     - high
     - Every doorbell write gets a sequence number, and a load applies to exactly the jobs posted after it in both rings. Bulk jobs on the other bank pass a pending load, and records still leave in ring order.
     - ``dv/tests/top/test_corners.py::reload_both_banks_queued`` for the bulk ring and ``::urgent_behind_long_bulk_queue`` with the urgent ring (``make top``)
   * - 9
     - A reset in mid-packet leaves the source finishing the old packet, which is taken for the next urgent job, so every later job decodes its predecessor's samples.
     - high
     - Each packet carries its job's tag on TID, packets that match no job are dropped through TLAST and counted, and a job that ends early consumes its packet through TLAST.
     - ``dv/tests/top/test_stream.py::reset_mid_packet`` and ``::harq_read_error_mid_packet`` (``make top``)
   * - 10
     - The posterior merge sees up to 2 n_m candidates (32 or 48), more than T_row (18 or 26) at one insert per cycle, so iterations would cost 1,152, 672 and 1,472 cycles.
     - high
     - The VNU back sorter inserts two candidates per cycle.
     - ``dv/tests/core/test_core.py::measure``, the three iteration-cost targets with every list at its cap (``make core``)
   * - 11
     - A bubble sorter with 6 or 7 live candidates needs three compare levels, about 2.45 ns, and the fallback of interleaving two rows per ECN doubles the check node latency. L_row then reaches 209 to 257, and w L_row alone exceeds the 450 and 1,000 cycle targets.
     - high
     - Four bubbles with a one-cycle pop, ECN levels that stream at a fixed lag, channel lists prepared one row ahead, L_row budgets per field and row weight, and no interleaving.
     - ``make pnr`` and ``make synth`` timing of the ECN and the VNU at 450 MHz, ``dv/tests/core/test_core.py::measure`` for L_row against the budgets (``make core``)
   * - 12
     - Reading 197 information symbols one per cycle takes 197 cycles, past the 64-cycle output target, and a large table writes the copy more than once per cycle.
     - high
     - The information copy is held in flip-flops with a write enable per symbol and read as one 128-bit beat per cycle.
     - ``dv/tests/top/test_latency.py::output_after_stop``, C64[142,71] and C64[378,197], to memory and to the stream (``make top``)
   * - 13
     - An urgent job that combines with a stored HARQ process reads up to 142 beats after dispatch, so it starts about 200 cycles after its last sample.
     - medium
     - The stored process is read at dispatch with read priority, the stream waits until it is in, and GF(64) records are 64 bits.
     - ``dv/tests/top/test_harq.py::urgent_combine_start_latency``, with the start within 64 cycles (``make top``)
   * - 14
     - Two bulk jobs on HARQ process 3, a first transmission and a retransmission that combines. The second job reads process 3 while the first one's write-back is still queued or waiting for its B response, so it combines with stale sums and its own write-back loses the first job's samples, with no error. The same happens across the two rings.
     - high
     - A process is locked from the dispatch of a job that uses it until the B response of its last write-back, and a later job on the process from either ring waits before reading it (interface specification, Where requests meet).
     - ``dv/tests/top/test_harq.py::retransmission_queued_behind``, within one ring and across the rings, with slow B responses (``make top``)
   * - 15
     - Thirty bulk decodes, then a load of slot 0, then an urgent decode on slot 0. The urgent descriptor is fetched long before the load's, no pending load is known, and the urgent job decodes with the old table.
     - high
     - Loads are posted through the BULK_LOAD doorbell, which names the slot. The block keeps up to four pending loads with their sequence numbers on chip, refuses a fifth with SLVERR, and checks them before dispatching any job (interface specification, Sequence numbers and table loads).
     - ``dv/tests/top/test_corners.py::fifth_load_refused`` and ``::urgent_behind_long_bulk_queue`` (``make top``)
   * - 16
     - Stream jobs with tags 5, 6 and 7 are queued and packet 5 never comes. Packets 6 and 7 are dropped as mismatches, job 5 never completes, and in-order retirement blocks the urgent ring for good.
     - high
     - A packet whose tag matches a later queued stream job ends the jobs ahead of it with MISSING_PACKET and goes to its own job. Only a packet that matches no queued job is dropped and counted (interface specification, Stream jobs).
     - ``dv/tests/top/test_stream.py::missing_packet`` and ``::wrong_tag_and_extra_packet`` (``make top``)
   * - 17
     - On the large build a GF(64) urgent job of row weight 4 becomes ready just after every pipeline has issued a row of a GF(256) bulk job of row weight 8. Its first row must write back after those rows, so with the plan's L_row budgets (110 and 200) it cannot issue for about 90 cycles, and with the published latencies (104 and 160) still at least 56, past the plan's 40-cycle switch wait and the 64-cycle start.
     - high
     - Replaced by the flush: the bulk rows in flight are dropped three cycles after the urgent go and replayed later, so the urgent job starts on empty pipelines (row 31).
     - ``dv/tests/core/test_preempt.py::switch_from_longer_rows`` (``make core``), and on the large build ``dv/tests/top/test_preempt.py::switch_from_longer_rows``, where the urgent job's STOP_TS - START_TS must equal its plan alone, and ``dv/tests/top/test_corners.py::urgent_with_heavier_rows`` (``make top``)
   * - 18
     - Two urgent C64[142,71] jobs back to back on the small build. Packet 2 is accepted into the second sample buffer while job 1 runs ten iterations, so job 2 starts about 7,000 cycles after its last sample and its output leaves after more than 14,000 cycles.
     - high
     - The early beats of the next urgent packet are accepted, but its last beat is held with TREADY low until context 1 can start the job at once. The latency bound carries the queueing time as its own term (interface specification, Latency).
     - ``dv/tests/top/test_stream.py::back_to_back_urgent_latency`` (``make top``)
   * - 19
     - Preemption between a bulk launch and its first issue. The bulk job relaunches at cycle 1000 and announces four rows, and the next urgent go comes at 1010, before any bulk row has issued. The lists are dropped only FETCH_LAT after the context's last issue, which came before the earlier suspension, so the bulk lists stay in the two-row queues and the urgent row 0 can take bulk row r's list.
     - high
     - The launch makes its timed announcements only while it is the issuer's state, so they stop when the issuer leaves, and the context's lists are dropped FETCH_LAT after the leave, which is never before FETCH_LAT after its last issue. No change was needed.
     - ``dv/tests/core/test_preempt.py::urgent_go_in_bulk_launch_window``, go at every cycle of a first launch's window, and ``::urgent_go_in_bulk_relaunch_window``, the same after a relaunch that follows an urgent job cut by its deadline at its go, which frees context 1 with no row issued (``make core``)
   * - 20
     - A stream job waits for a free sample buffer half, and a stale packet with another tag arrives after a reset. Only the engine's step that takes samples raises TREADY, so the stale packet is either taken as the job's samples or blocks the job's own packet until its deadline.
     - high
     - irb_host_stream drives TREADY itself for dropped packets and for the rest of an ended job's packet, and only a matched packet of a dispatched job reaches irb_harq. The RTL already worked this way and the documents now say so.
     - ``dv/tests/top/test_stream.py::stale_packet_while_head_job_waits``, with a reset in mid-packet (``make top``)
   * - 21
     - An urgent job fails in its sample stage after its core start (a read error on its last sample beat, STREAM_LENGTH, or MISSING_PACKET with DETAIL 2). It never gets its go, and a scheduler job ends only by converging, max iterations or a deadline cut, so context 1 holds the job for good and no later urgent job starts.
     - high
     - The core is started when the job is dispatched to irb_harq. A job that ends in its sample stage without a go is aborted in the core one cycle later, or withdrawn when the core has not taken its start, and the abort releases the context's scheduler job and planner without a status record.
     - ``dv/tests/core/test_preempt.py::abort_before_go`` in both contexts (``make core``), ``dv/tests/unit/test_harq.py::stream_deadline`` (``make unit``) and ``dv/tests/top/test_stream.py::sample_error_after_core_start`` (read error on the last sample beat, short packet and a deadline in mid-packet, each followed by an urgent job) (``make top``)
   * - 22
     - A suspended bulk job is checked against its deadline once its new plan is ready, about M + 11 cycles after the suspension, while its own last rows may still be in flight. A cut then starts the syndrome pass while rows still write decisions, so the weight, the packed symbols and ROWS are undefined. With MAX_ITER reached at the suspension, the planner plans one more iteration and the job can be cut instead of stopping at max iterations.
     - high
     - The waiting check of a suspended job starts only once its own rows have drained and is skipped when its kept row is past MAX_ITER.
     - ``dv/tests/core/test_preempt.py::cut_with_own_rows_in_flight`` and ``::suspended_after_last_iteration`` on the small build (``make core``). Both also pass on the RTL before the fix, so they guard the rule without showing the fault
   * - 23
     - A stream job is queued, software posts a second urgent job and clears CTRL.EN before it is fetched. No condition of the first-beat rule can hold, so the queued job never gets its packet and STATUS.BUSY never reads 0.
     - medium
     - A first beat can also be matched while CTRL.EN is 0 and no urgent descriptor read is in flight, and a packet of a job that is still unfetched is then dropped.
     - ``dv/tests/top/test_stream.py::quiesce_with_unfetched_urgent_descriptor`` (``make top``)
   * - 24
     - The second of two back-to-back urgent jobs starts only after the first job's done plus M + 11 cycles of planning, so its first row comes 117 cycles or more after the first job's stop, and for a stream job the held last beat adds to Q beyond the first job's stop, past the latency bound.
     - medium
     - A job that has not launched since its start may launch before its first plan when its first iteration fits its deadline on its table slot's span (row 29). After an urgent job that converged, the rows behind the converging row are flushed, so the next one does not wait for them (row 28).
     - ``dv/tests/core/test_preempt.py::urgent_back_to_back`` and, for a previous job that converged, ``::urgent_after_converged_urgent``, each holding the second job's first row to 64 cycles after the previous stop (``make core``), and ``dv/tests/top/test_stream.py::back_to_back_urgent_latency`` against the start target and the latency bound (``make top``). The README's Measured results give the figures
   * - 25
     - On the large build a GF(256) urgent job arrives while a GF(256) bulk job is in its first iteration. The last bulk announcement holds a generator for up to 38 cycles, and the urgent launch waits for it, so its first row can come about 75 cycles after the go.
     - medium
     - Announcements made at a row's issue wait in the scheduler until their pipeline's generators are free, and a leave drops the waiting ones, so the left job's last announcements no longer hold a generator.
     - ``dv/tests/core/test_preempt.py::gf256_urgent_behind_gf256_first_iteration`` on the large build, every start within 64 cycles of the go (``make regress``)
   * - 26
     - The urgent ring dispatches strictly in ring order, so an urgent job on bank 1 waits behind an urgent job on bank 0 that waits for a pending load, while the interface specification's example says it runs at once. The same rule for bulk jobs holds a job on the other bank until the held job's samples are in.
     - medium
     - In both rings a job on the other bank passes a job held by a pending load, except a later job with HARQ_EN on the held job's HARQ process, which waits behind it so that it cannot combine before the held job's write-back.
     - ``dv/tests/top/test_load.py::other_bank_passes_pending_load_bulk`` and ``::other_bank_passes_pending_load_urgent``, and for the HARQ exception ``::harq_job_waits_behind_held_job_bulk`` and ``::harq_job_waits_behind_held_job_urgent``, where a job without HARQ on the other bank passes the held job and one on its HARQ process starts only after the held job's stop (``make top``)
   * - 27 (F1)
     - A bulk job at its iteration limit issues its last row in cycle t and stops there, and an urgent go comes at t + 20. The flush drops the job's last rows, which write back after t + L_row, but the job has already stopped, so its done, status and packet report a job whose last rows never wrote back. A job cut at an iteration boundary fails the same way, and its cut no longer holds once its dropped rows are replayed later.
     - high
     - A job's issue side ends at its last row or at its boundary cut, and the job stops only at its last write-back. A flush before then rolls the issue-side end and the cut back with the kept row, and the deadline is checked again while the job is suspended and at its resume.
     - ``dv/tests/core/test_preempt.py::flush_in_last_rows``, ``::suspended_deadline`` and ``::preemption_sweep`` (``make core``, ``make regress``), and ``dv/tests/unit/test_sched.py::preempt_replay``, a go in each of the last L_row cycles after the last row (``make unit``)
   * - 28 (F2)
     - An urgent job converges in cycle w while a bulk job is suspended, and the next urgent job is already queued. A flush in w + 3 that also dropped rows that cannot be replayed, such as the rows of another context's job in flight, would lose their updates.
     - high
     - A flush is taken only where every row in flight may be dropped: at an urgent go, where only the bulk job's rows are in flight, and behind a converging row, where only rows of the converging job are. Rows of only one job are ever in flight, because the issuer keeps a job until its last write-back. Rows between the converging write-back and the flush cycle are discarded at their write-back as before.
     - ``dv/tests/core/test_preempt.py::converging_flush``, ``::flush_at_converging_row`` and ``::urgent_after_converged_urgent`` in both contexts (``make core``), and ``dv/tests/unit/test_sched.py::convergence_stop`` (``make unit``)
   * - 29 (F3)
     - An urgent job with a deadline 2,000 cycles after its go runs C64[142,71] on the small build. ``M L_row`` is 7,384 cycles, so the bound never fits the deadline and the job waits about M + 11 cycles for its plan, and every urgent job with a realistic deadline starts later than one without.
     - medium
     - irb_code computes each slot's exact first-iteration span, W_1 - I_1 of the empty-pipeline plan from position 0 and the largest over the offsets, when the table loads, and a new job launches on it.
     - ``dv/tests/top/test_latency.py::urgent_deadline_launch`` on both builds, on an idle context and queued behind another urgent job (``make top``), ``dv/model/tests/test_planner.py::test_slot_span_is_the_first_iteration_of_the_plan`` (``make model``) and ``dv/tests/unit/test_sched.py::launch_on_span`` (``make unit``)
   * - 30 (F4)
     - A memory-source decode job reaches its deadline in mid-read and ends with DEADLINE_PASSED before its go. Its sample stage keeps reading, so the next job of the same context waits for reads it does not need, and beats still in flight can land in that job's sample half.
     - high
     - The job's sample stage stops at the deadline: it makes no further read, takes and discards the beats of the requests already made before the engine takes its next job, writes no record back and frees the process lock.
     - ``dv/tests/top/test_deadline.py::deadline_mid_read_then_next_job`` with slow read data (``make top``)
   * - 31 (F5)
     - Flushing only where the two jobs differ in field or largest row weight leaves a same-kind switch draining the bulk rows, so rows of both contexts are in flight together and the write-back record, which assumes one L_row, must then hold rows of both. A later switch of another kind would flush rows of both contexts, including the urgent job's.
     - medium
     - A flush is taken at every preemption of a launched bulk job. The cost is the replay of the dropped rows, less than L_row + START_LAT per flush, and a resumed bulk job makes no progress when urgent jobs start less than ``START_LAT + L_row - 2`` cycles after its resume launch. The README derives the bulk latency bound from it.
     - ``dv/tests/core/test_preempt.py::urgent_spacing`` and ``::switch_both_ways`` (``make core``, ``make regress``) and the bulk bounds of ``dv/tests/top/test_mixed.py::random_mixed_run`` (``make top``)
   * - 32
     - A dispatched urgent stream job misses its deadline in mid-packet and retires while the rest of its packet is still to come, and the next urgent job is allocated its window entry two cycles later. The stream matcher took its owner's state from that entry, so it stalled the rest of the packet until the new job's dispatch, could dispatch the new job on the old packet's ownership, and, when the new job ended before its dispatch, drained the old packet itself while irb_harq waited to skip it and then ate the next job's packet.
     - high
     - irb_host_stream keeps its own record that the packet's owner was dispatched, passes the packet to irb_harq through TLAST from then on, whatever happens to the owner's window entry, and drops its owner output after the dispatch, so the entry's next job is never taken as the packet's owner.
     - ``dv/tests/top/test_stream_reuse.py`` on both builds (``make top``, ``make regress``), where five of its cases hung before the fix, and the ``stream_owner`` proof (``make formal``)
   * - 33 (Q1)
     - A 64-QAM symbol received eight times at level +7 sums to 8 x 7 x 12 = 672, which a 10-bit sum saturates at 511. Its nearest eightfold level becomes +5, and at count 15 every outer level decodes as an inner one, so a noiseless frame fails to decode.
     - high
     - QAM dimension sums are 12 bits wide, which the record and the sample buffer word have room for because D <= m / 2. A QAM transmission of a symbol whose count is already 15 adds nothing, so no sum passes 15 x 127. BPSK sums are unchanged.
     - ``dv/tests/top/test_qam.py::combining_chain``, 64-QAM and 16-QAM up to count 15 on noiseless and noisy frames, both builds, matched to the model (``make top``), and ``dv/tests/unit/test_harq.py::qam_count_stop`` (``make unit``)
   * - 34 (Q2)
     - A clipping distance of ``k^2 dmax A_3^2`` with A_3 = 12, p = 8 and dmax = 40 gives ``recip_1`` = 742,741, past the 17-bit reciprocal, and no dmax that PARAMS accepts fits.
     - high
     - Every modulation's dmax is in units of ``A_1^2`` = 1,024, so the PARAMS rule that bounds the BPSK reciprocal and distance bounds them for every modulation. The level costs are summed with saturation at the clipping distance.
     - ``dv/tests/unit/test_code.py::qam_params_extremes`` (``make unit``) and ``dv/tests/top/test_qam.py::params_extremes``, decodes at the PARAMS extremes of each modulation (``make top``)
   * - 35 (Q3)
     - An urgent 64-QAM C64[142,71] job from memory reads 18 beats, which arrive in about 17 cycles but take 48 cycles at three symbols a cycle, so its first row comes about 78 cycles after the last read beat.
     - medium
     - The engine paces its sample reads by the room in its own buffer, so the 64-cycle start holds from the last sample read beat for every modulation.
     - ``dv/tests/top/test_latency.py::qam_urgent_latency``, stream and memory on both builds, by the shared check of every urgent job (``make top``)
   * - 36 (Q4)
     - irb_harq writes the channel hard decisions into the decision store as per-bit signs. For a 64-QAM symbol that irb_chan decides as 45 it writes 3, so the first-touch check fires and a job cut before its first iteration outputs wrong symbols.
     - medium
     - irb_harq takes the nearest level of each dimension with irb_chan's thresholds and tie rule.
     - ``dv/tests/top/test_qam.py::cut_before_first_iteration``, output matched to the model for every modulation (``make top``)
   * - 37 (Q5)
     - A per-process modulation register reset to BPSK refuses a legitimate 16-QAM retransmission after a reset or a HARQ_BASE rewrite, and passes a BPSK job that combines with a 16-QAM record.
     - low
     - The state is unknown after reset and after each HARQ_BASE write, and a combine against an unknown state is taken. A combine against a known, different modulation fails with FIELD (DETAIL 9).
     - ``dv/tests/top/test_qam.py::modulation_state``, a combine after reset, after a HARQ_BASE write and a refused mismatch (``make top`` on the small build, ``make regress`` on the large one), and ``dv/tests/unit/test_harq.py::qam_mod_state`` with a failed write-back and a HARQ_BASE write in the cycle of a write-back's end (``make unit``)
   * - 38
     - Two urgent jobs on one slot, the second with its deadline five cycles after the first one's stop. The second is started in the core only when the first is done, its span does not fit, and the cut waited for its first plan, about M + 11 cycles after the start, so it was cut 82 cycles after its deadline on the small build (192 on the large one). Its go could also fall in its deadline's own cycle, because irb_host issued it one cycle before the core sees it.
     - high
     - A waiting job is cut from the cycle after its go on its launch row's plan, before that plan on the slot's span while its next row is its first, and on L_row otherwise. The span check is made from the start ports in the start cycle. irb_host holds a memory job's go back from the cycle before its deadline, and the job ends at its deadline with DEADLINE_PASSED.
     - ``dv/tests/top/test_deadline_cut.py``, deadlines swept from 1 to 500 cycles after the first job's stop on both rings and both builds (``make top``), ``dv/tests/unit/test_sched.py::deadline_before_span`` and ``::suspended_cut`` (``make unit``) and ``dv/tests/core/test_deadline_span.py`` (``make core``)
   * - 39
     - Each unit was synthesized with 30 % of the period outside every port, so a path through logic in two units could take 140 % of the period. irb_sched's table position left at about 990 ps and irb_code formed its row memory address from it without a register, about +222 ps joined before wires. A row request went from irb_core or irb_enc through irb_code_arb to irb_code, whose acknowledge depended on the table request, and back to the client in one cycle, in no timed run.
     - medium
     - irb_code registers its table and pass requests and reads the row memory in the next cycle, so a row still arrives two cycles after its request. A pass request waits in a one-row hold, so its acknowledge depends only on the request and registers. The level runs of ``make synth`` read the units' timing models, so every path between units is timed against the level's floor.
     - the irb_top, irb_core and irb_pipe level runs on the units' timing models (``make synth``), ``dv/tests/unit/test_code.py`` (``make unit``) and the encode, decode and load tests at the top level (``make top``)
   * - 40
     - A stream job with deadline D whose last beat is accepted in cycle D - 5 has the core's go eight cycles later, in D + 3, because irb_host held back only a memory job's go and the core's deadline rules start at the go. The core cuts the job in D + 4 with zero iterations, so its STOP_TS is after D although its last beat was in before D. On the small build every last beat from D - 8 to D - 1 gave a STOP_TS from D + 1 to D + 8.
     - medium
     - irb_host holds the go of every decode job back from the cycle before its deadline. A stream job whose last beat is in and whose go has not reached the core ends with DEADLINE_PASSED (DETAIL 2) at its deadline, or in the cycle after a last beat accepted at D or D + 1, as a memory job that waits for the core does. A last beat counts only while the counter reads at most D + 1, because from D + 2 the sample engine ends the job with MISSING_PACKET. Its samples are in, so with HARQ_EN its record is still written back.
     - ``dv/tests/top/test_stream_deadline.py`` (both builds, ``make top``), which failed on the RTL before the repair with cuts at D + 1 to D + 8, and ``dv/tests/top/test_stream_timing.py::last_beat_at_deadline``. Its sweeps also hold a last beat accepted at D + 2 or D + 3 to MISSING_PACKET from D + 5, which the first version of the repair ended in the cycle after the beat
   * - 41
     - With a driving cell on every input, the reset reached the output gates of irb_host and irb_harq through the buffer chain that synthesis builds on the reset net, and both units fell below the 500 ps floor on reset-to-port paths (+363.5 and +350.8 ps in the large build). In the level runs the driving cell drove the reset pins of every unit model at once (irb_pipe +207.3 ps, irb_core -3,263.9 ps).
     - medium
     - irb_harq no longer gates its outputs with the reset, and irb_top_host gates irb_host's interface ports, where the reset has little load. The netlist timing of a level gives each unit model's reset a buffer of its own, the driving cell of the unit's own run.
     - ``dv/tests/unit/test_harq.py::outputs_low_in_reset`` (valids low from the first edge in reset, ``make unit``), the top-level reset checks (``make top``), and ``make synth`` of irb_host and irb_harq on both builds
   * - 42
     - In the large build's irb_pipe every lane's edge RAM read its old messages on the same read_fire tap of the issue delay line, so synthesis merged the lanes' write enables (the inverse of the read enable) into one net that drove the write-enable pins of all 56 macros and every lane's address multiplexer through one BUFx2, 942 ps on that stage. The level had +305.9 ps of setup slack against the 500 ps floor.
     - low
     - Each lane registers its own read enable and address a cycle ahead of read_fire, and a lane reads only below the row's degree, so the copies differ and synthesis keeps one per lane. A lane at or above the degree keeps its last read, which no stage uses, and its write buffer drains on those cycles.
     - ``make synth`` of irb_pipe on both builds, the decoder-core tests (``make core``), and irb_pipe's assertions that each lane's enable and address equal the row's read at read_fire
