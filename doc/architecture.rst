Irbid-LDPC microarchitecture
============================

Irbid-LDPC decodes nonbinary LDPC codes over GF(64) and GF(256) with a layered mu-EMS decoder.
A job's rows are processed in the order given by its code table, over P row pipelines that share one posterior store per decoding context.
Each row pipeline fetches the posteriors of the row's columns, forms the extrinsic lists, runs a bubble check node, merges the new check messages back into the posteriors and writes them back.
A column interlock in the scheduler makes the result equal to sequential layered decoding in the table's row order, whatever the timing, so the bit-accurate model in ``dv/model`` needs no timing to match decisions.

This document fixes the arithmetic and the timing contract that the RTL and the model share.
What is seen at the ports and registers is in the interface specification (``doc/interface.rst``).

Builds
------

The build is chosen by a configuration package (``rtl/cfg``) and its file list (``rtl/irb_small.f``, ``rtl/irb_large.f``).
The RTL is the same for both.

==========================  ===============  =======================
Parameter                   Small            Large
==========================  ===============  =======================
Fields                      GF(64)           GF(64), GF(256)
Symbols N, max              192              384
Check rows M, max           96               192
Row weight, max (DC_MAX)    6                8
Column weight, max          4                4
Edges, max                  576              1,536
Row pipelines (PIPES)       2                4
Posterior banks             6                8
Bank depth                  32               48
==========================  ===============  =======================

Fields and symbols
------------------

GF(64) uses the polynomial x^6 + x^4 + x^3 + x + 1 and GF(256) uses x^8 + x^4 + x^3 + x^2 + 1.
These are the default (Conway) polynomials of the galois package, so the model uses ``galois.GF(2**m)`` unchanged.
A symbol is an m-bit integer whose bit i is the coefficient of alpha^i, and addition is XOR.
Code bit i of a symbol is bit i of that integer, and samples of a symbol arrive in the order i = 0 to m - 1.
With BPSK, bit 1 is sent as +1 and bit 0 as -1, and Symbol-level demapping gives the QAM constellations.

Lists
-----

Every message is a list of at most n_m entries (symbol, value), a floor and a length.
A symbol that is not listed has the floor value.
Values are possibilities, so a larger value is more likely.
All values are unsigned integers of VAL bits with a top value VMAX.

=========  =====  ===========  =====  ======  ======
Field      n_m    VAL bits     VMAX   T_row   m
=========  =====  ===========  =====  ======  ======
GF(64)     16     9            511    18      6
GF(256)    24     10           1023   26      8
=========  =====  ===========  =====  ======  ======

GF(64) jobs use the same widths in both builds, so a GF(64) job decodes identically on the small and the large build.

Every list leaves every unit *normalized*: its largest value is exactly VMAX.
Normalizing a set of raw (possibly negative or wider) values with maximum ``top`` maps each value v to ``max(v - top + VMAX, 0)``, and the floor the same way.
In RTL a list travels as ``irb_pkg::list_t``: ``NM_MAX`` entries, ``floor_val`` and ``len``.
Entries at positions ``len`` and above are don't-care, and entry 0 is the first entry of the list.

Two orders are used.
The *value order* sorts by value, largest first, and breaks ties by the smaller symbol first.
The posterior and the extrinsic list are held in value order.
Check messages are held in the order in which the check node produced them, which is non-increasing in value except where the streaming rule below lets an entry arrive late.

The mean of a list is ``(sum of the listed values + (q - len) * floor) >> log2(q)``, computed exactly in enough bits (no saturation).

Channel lists (Algorithm 1 in integers)
---------------------------------------

Each symbol j of a job has m summed samples ``Y[i]`` (signed, 10 bits, saturated to -512..511), a receive count k (0 to 15) and a shortened flag, as written by irb_harq.
A sample of value 32 stands for the BPSK amplitude 1.0 (``CHAN_AMP`` = A = 32).

Hard decision
  Bit i of the hard decision h is 1 when ``Y[i] > 0`` and 0 otherwise.

Distances
  With ``mag[i] = |Y[i]|``, the squared distance of the hard decision from the k-fold constellation point is
  ``D_hd = sum over i of (mag[i] - k*A)^2``.
  Flipping bit i adds ``cost[i] = 4*k*A*mag[i]``.
  The distance of symbol x is ``d(x) = D_hd + sum of cost[i] over the bits i where x and h differ``.
  This is k times the summed per-transmission squared distance of the k transmissions, plus a term that is the same for every symbol, so the clipping distance is scaled as well.

k-fold dmax and reciprocal
  For count k the clipping distance is ``dmax_k = k^2 * dmax * A^2`` (dmax is the table's integer dmax, 40 or 70).
  Its reciprocal is ``recip_k = floor((2^p - 1) * 2^24 / dmax_k)``, held in ``RECIP_W`` = 19 bits, where p is the table's p (8 or 9).
  irb_code computes both for k = 1 to 15 with a sequential divider when a table is loaded.
  The loader accepts p from 1 to the field's VAL bits and dmax from 1 to 145 with ``2^p - 1 < 32 * dmax``, which keeps ``recip_1`` within 19 bits and ``dmax_15`` within the 25-bit distance.
  For example, p = 8 takes a dmax of 8 (255 < 256) but not 7, and p = 9 takes 16 but not 15.
  The largest reciprocal of GF(64) is ``floor(511 * 2^14 / 16)`` = 523,264 (p 9, dmax 16, k 1), and GF(256) with p = 10 and dmax 32 reaches ``floor(1023 * 2^14 / 32)`` = 523,776, both below 2^19.

Possibility
  ``L(x) = ((dmax_k - min(d(x), dmax_k)) * recip_k) >> 24``, a value from 0 to 2^p - 1.

Flip order
  The bits are ranked by (cost, bit index), smallest first, so rank r names a bit.
  A flip pattern is a set of ranks, and its *rank mask* is ``sum of 2^r``.
  Patterns are ordered by (sum of costs, rank mask), smallest first.
  The channel list is the first n_m + 1 patterns in that order: entries 0 to n_m - 1 are listed and pattern n_m gives the floor.
  Entry e has the symbol ``h XOR (bits of pattern e)`` and the value ``L(symbol)``.
  Pattern 0 is the empty pattern, so entry 0 is the hard decision.
  The RTL enumerates patterns with a merge network (stage r merges the running list with itself plus bit r, ties to the entry without bit r, keeping n_m + 1 entries), which produces exactly this order.
  The model sorts all q patterns with the same key.

Normalization
  The values are normalized so that entry 0 has VMAX: ``v = L(x) - L(h) + VMAX``.
  The list length is n_m.

Floor
  The floor is placed CHAN_FLOOR_OFFSET below the normalized value of the floor pattern: ``floor = max(L(floor pattern) - L(h) + VMAX - CHAN_FLOOR_OFFSET, 0)``.
  CHAN_FLOOR_OFFSET is 16 for GF(64) and 32 for GF(256).
  The floor pattern's own value is too optimistic for the many symbols behind it, which is why it is lowered (see Decoding accuracy).
  Punctured and shortened symbols below keep their fixed floors.

Punctured symbol (k = 0, not shortened)
  All-equal list: symbols 0 to n_m - 1 in order, every value VMAX, floor VMAX, length n_m.
  Its hard decision is 0.

Shortened symbol
  Known zero: one entry (0, VMAX), floor 0, length 1.
  The shortened flag wins over a nonzero count, which a stored HARQ record from another shortening can leave.
  Its hard decision is 0.

Symbol-level demapping (16- and 64-QAM)
---------------------------------------

A decode job can take its samples from BPSK, 16-QAM or 64-QAM, chosen by the descriptor's MOD field (interface specification, Descriptors).
The block never sees a complex point.
Every QAM point is two PAM dimensions (I and Q), each with its own Gray labels, and the block takes one signed 8-bit sample per dimension.
So the three modulations are PAM with b = 1, 2 and 3 bits per dimension, and a symbol of m bits rides on D = m / b dimensions.
BPSK is the case b = 1, and every rule below gives exactly the lists and decisions of the channel lists above for it.

=========  ===  ===================  ================  ================  ===========================
MOD        b    Level unit A_b       D for GF(64)      D for GF(256)     Levels, sample units
=========  ===  ===================  ================  ================  ===========================
0 BPSK     1    32 (``CHAN_AMP``)    6                 8                 -32, +32
1 16-QAM   2    24 (``QAM_AMP16``)   3                 4                 -72, -24, +24, +72
2 64-QAM   3    12 (``QAM_AMP64``)   2                 refused           -84, -60, ..., +60, +84
=========  ===  ===================  ================  ================  ===========================

We picked the units so that the outer levels keep at least 43 sample units of headroom below 127 for noise, against 95 for BPSK.

Dimensions and labels
  Dimension d of a symbol (d = 0 to D - 1) carries its code bits ``d b`` to ``d b + b - 1``, and label bit j is code bit ``d b + j``.
  Level L of a dimension (0 to 2^b - 1) has the amplitude ``a_L A_b`` with ``a_L = 2 L - 2^b + 1`` and carries the label ``Gray(L) = L XOR (L >> 1)``.
  For 16-QAM the levels -3, -1, +1, +3 (in units of A_2) carry the labels 00, 01, 11, 10.
  The transmitter's side of this mapping is in the interface specification (Samples).

Sums
  irb_harq adds the samples of every transmission of a symbol per dimension, so a symbol with count k has D sums ``Y[d]``.
  A QAM sum is ``QSUM_W`` = 12 bits wide and sits at bits ``12 d + 11`` to ``12 d`` of the flat sum vector of ``sym_samples_t`` and of the HARQ record, which have room for it because D <= m / 2.
  BPSK sums keep their 10 bits, their places and their saturation.
  A QAM transmission of a symbol whose count is already 15 adds nothing, neither to the sums nor to the count, so the sums always belong to the count they are stored with.
  Otherwise each addition saturates to -2,048 and 2,047, which a record written by the block never reaches (15 x 127 = 1,905).

Level costs
  For a symbol with count k >= 1, the cost of level L in dimension d is ``c_d(L) = (Y[d] - k A_b a_L)^2``.
  The nearest level ``L*_d`` is the number of thresholds ``k A_b (2 j - 2^b)``, j = 1 to 2^b - 1, that ``Y[d]`` exceeds strictly.
  It is the level of least cost, and a tie between two levels goes to the lower one.
  The hard decision h takes ``Gray(L*_d)`` in the bits of each dimension d.
  The excess cost of a level is ``e_d(L) = c_d(L) - c_d(L*_d)``, which is 0 for the nearest level and at least 0 for every other.
  It is a multiple of k, because ``e_d(L) = k A_b (a* - a_L) (2 Y[d] - k A_b (a* + a_L))`` with ``a* = a_{L*_d}``, so the RTL can carry ``e_d(L) / k`` in the merge network and multiply by k once, as it does for BPSK.
  For BPSK the one other level has ``e = 4 k A |Y|``, the flip cost of the channel lists above.

Distance and clipping
  A candidate symbol x takes the level ``L_d(x)`` in each dimension, and its distance is ``d(x) = min(sum over d of c_d(L_d(x)), dmax_k,b)``.
  The clipping distance is ``dmax_k,b = k^2 dmax_b 1,024``, where ``dmax_b`` is the table's dmax for the modulation (Code table image), always in units of BPSK's ``A_1^2 = 1,024``.
  Its reciprocal is ``recip_k,b = floor((2^p - 1) 2^24 / dmax_k,b)``.
  The loader's PARAMS rule holds for every ``dmax_b``, so every reciprocal fits in 19 bits and every clipping distance in 25 bits, as for BPSK.
  Because each modulation has its own dmax under the one p of the table, a GF(64) table with p = 8 can give 64-QAM a dmax as small as 8 while BPSK keeps 40.
  irb_code computes both for every modulation and every count 1 to 15 when a table loads.
  The sum of the level costs can pass 25 bits for D = 4, so the RTL saturates each partial sum at ``dmax_k,b``, which gives the same ``d(x)``.
  Possibility, normalization against entry 0 and the floor follow the channel lists above unchanged.

Level order and dimension order
  The levels of dimension d are ranked by ``(e_d(L), L)``, smallest first, so rank 0 is the nearest level, and ``rho_d(L)`` is the rank of level L.
  The dimensions are ranked by ``(e_d of their rank-1 level, d)``, smallest first, and dimension rank s names a dimension ``dim(s)``.
  For BPSK these are the bit ranks of the channel lists above.
  The key of a candidate x is the pair ``(sum over d of e_d(L_d(x)), sum over s of rho_dim(s)(L_dim(s)(x)) 2^(b s))``, compared as integers, smallest first.
  The first part is the exact sum, without clipping.
  The channel list is the first n_m + 1 candidates in key order, with entries 0 to n_m - 1 listed and candidate n_m giving the floor.
  Candidate 0 is the hard decision.

Merge network
  The list generator keeps the structure of the BPSK one.
  Stage s takes the running list in key order and merges 2^b copies of it, copy r adding the excess cost of the level of rank r in dimension ``dim(s)``, and it keeps the first n_m + 1 entries.
  A tie between copies goes to the copy of the lower rank, and entries of one copy keep their order.
  There are D stages, which produce exactly the key order above, because the later stage's level rank is the more significant part of the second key.
  For example, a 64-QAM symbol of GF(64) passes two stages of eight-way merges, where BPSK passes six stages of two-way merges.

Punctured and shortened symbols
  These keep their fixed lists and a hard decision of 0 for every modulation.

Timing
  The generator keeps ``CHAN_LAT = n_m + 20`` cycles and one symbol every T_row cycles for every modulation, so T_row, L_row, START_LAT, the cycle figures and the urgent start path are those of BPSK.
  ``dv/tests/unit/test_chan.py`` measures the latency and the rate of every modulation.

The modulation of each context's job reaches irb_prep with the job's launch (from ``i_start_mod`` of irb_core), together with the constants that irb_core picks for the job's slot and modulation, and irb_prep passes both to the generators with each symbol.
irb_harq writes the hard decision of every column into the decision store with the rule above, so the store and the first list agree for every modulation.

VNU front: extrinsic, mu rule and permutation
----------------------------------------------

Inputs for one edge: the column's posterior P (or its channel list on the column's first touch in the job), the edge's old check message C (empty in the job's first iteration), the edge coefficient h and the table's offset c.
An empty old message has length 0 and floor 0.

1. Extrinsic floor ``ef_raw = P.floor - C.floor``.
2. For each listed entry (x, p) of P, in P's order: ``e_raw(x) = max(p - C(x), ef_raw)``, where C(x) is C's listed value for x or C's floor.
   Symbols listed only in C are not carried.
3. Normalize with ``top`` = the largest ``e_raw``.
   The normalized extrinsic E keeps P's symbols, P's length and the floor ``ef``.
4. Sort E into value order.
   This is the *full extrinsic*, which goes unpermuted to the pipeline's extrinsic FIFO for the VNU back.
5. mu rule: ``mu = mean(E) - c`` (signed).
   Entries with value below mu are dropped.
   Entry 0 has VMAX, which is never below the mean, so at least one entry remains.
   When mu is above every entry but the first, the list has one entry.
6. Permute: every symbol x of the truncated list becomes ``h * x``.
   The order of the entries does not change.
   This *truncated permuted extrinsic* goes to the check node, with the floor ef.

Check node: elementary check nodes (ECN)
----------------------------------------

An ECN combines two lists A and B into a list O whose symbol for a pair (i, j) is ``A.sym[i] XOR B.sym[j]``.

Bound and candidate value
  Inside the check node every list carries a *bound* beside its floor.
  For the check node's own inputs the bound is the floor.
  An ECN's output bound is ``b = max(A.val[0] + B.bound, A.bound + B.val[0]) - VMAX``, a value that every unlisted output symbol is known to reach.
  With ``s(i, j) = A.val[i] + B.val[j]``, the output value of an accepted pair is ``max(s(i, j) - VMAX, b)``.
  Inputs are normalized, so entry 0 of the output is always (A.sym[0] XOR B.sym[0], VMAX).

Output floor
  At the end of the row the output floor is ``max(min - CN_FLOOR_OFFSET, b)``, where min is the smallest value in the output list, whatever its length.
  CN_FLOOR_OFFSET is 8 for GF(64) and 16 for GF(256).
  The bound alone makes unlisted symbols far too unlikely and the decoder then diverges, while the smallest listed value makes them too likely, so we go a fixed step below it.
  For example, a GF(64) output with values 511, 480 and 470 and a bound of 200 gets the floor 462, and with a bound of 465 it gets 465.
  A consumer ECN uses only its producer's bound, which is known from the producer's first step, so the floor rule does not affect streaming.

Bubbles
  Four bubbles walk four lines of the candidate matrix, which together cover rows 0 and 1 and columns 0 and 1 without overlap.

  ======  =========  ========================
  Bubble  Start      Advance after a pop
  ======  =========  ========================
  0       (0, 0)     (0, j) to (0, j + 1)
  1       (1, 0)     (1, j) to (1, j + 1)
  2       (2, 0)     (i, 0) to (i + 1, 0)
  3       (2, 1)     (i, 1) to (i + 1, 1)
  ======  =========  ========================

Steps
  An ECN runs exactly n_m + 2 steps per row, numbered 0 to n_m + 1.
  At each step a bubble is a *candidate* when both of its entries A[i] and B[j] are visible at that step (see Streaming).
  The candidate with the largest ``s(i, j)`` is popped, ties to the lower bubble number, and that bubble advances.
  A step with no candidate pops nothing.
  A popped pair whose output symbol has already been output in this row is dropped.
  Otherwise it is output, as the next entry of O, until O holds n_m entries; later pops are dropped.
  Duplicate removal is exact: every symbol output earlier in the row counts, including those of the last few steps, which the RTL forwards around its pipelined flag lookup.

Streaming
  Every ECN of a check node has a level.
  The check node's own inputs have level -1 and are fully visible from step 0.
  An ECN has level ``1 + max(level of its inputs)``, and its step t happens at global step ``level * ECN_LAG + t``.
  An entry that its producer popped (and output) at global step g is visible to a consumer from global step ``g + ECN_VIS`` on.
  ECN_LAG is 8 and ECN_VIS is 4.
  A late entry is simply not a candidate yet, so a consumer's output can leave value order where a late entry had a larger sum than an entry popped before it.

Check node: forward-backward network and scaling
------------------------------------------------

A row of weight d_c (3 to DC_MAX) has inputs U_0 to U_{d_c-1}, the truncated permuted extrinsics of its lanes.
Lane k carries the row record's k-th edge word, so U_k is the extrinsic of that edge and O_k becomes its new message.
The forward, backward and merge ECNs are, with A the first argument:

* forward ``F_1 = ECN(U_0, U_1)`` and ``F_k = ECN(F_{k-1}, U_k)`` for k = 2 to d_c - 2,
* backward ``B_{d_c-2} = ECN(U_{d_c-1}, U_{d_c-2})`` and ``B_k = ECN(B_{k+1}, U_k)`` for k = d_c - 3 down to 1,
* outputs ``O_0 = B_1``, ``O_{d_c-1} = F_{d_c-2}`` and ``O_k = ECN(F_{k-1}, B_{k+1})`` for k = 1 to d_c - 2, where ``F_0 = U_0`` and ``B_{d_c-1} = U_{d_c-1}``.

That is 3(d_c - 2) ECNs at levels 0 to d_c - 3.
For d_c = 3 the outputs are ``O_0 = ECN(U_2, U_1)``, ``O_2 = ECN(U_0, U_1)`` and ``O_1 = ECN(U_0, U_2)``.

Each output entry and floor is scaled in 1/32 steps with the table's scale s (0 to 32, checked by the loader; s = 0 makes every check message flat): ``v' = VMAX - (((VMAX - v) * s) >> 5)``.
The scaled output keeps the ECN's entry order.

VNU back: posterior merge
-------------------------

Inputs for one edge: the full extrinsic E from the FIFO (unpermuted, value order), the check node's output O for the lane and the edge's h^-1.

1. New message ``N``: every symbol y of O becomes ``h^-1 * y``, order and values kept.
   N is written to the edge memory as the edge's next old message.
2. The union of the symbols of E and N gives raw values ``E(x) + N(x)``, where a symbol not listed in a list takes that list's floor.
   The raw floor is ``E.floor + N.floor``.
3. The union is sorted into value order and its first n_m entries are kept (fewer if the union is smaller).
4. The result is normalized with the first entry's value as ``top``.
   This is the new posterior.
5. The decision is the first entry's symbol, or 0 when the normalized floor is VMAX (every symbol then ties).

Layered decoding, stop rule and status
--------------------------------------

The decision store of a job starts with the channel hard decisions.
Rows are processed in the table's row order, iteration after iteration.
When a row writes back, its columns' new decisions replace theirs in the decision store, and the row is *satisfied* when ``sum over its edges of h * decision(column) = 0``.
The row *changed* when any of its columns' decision differs from the value in the store before the write.

A per-context run counter is cleared when a row is unsatisfied or changed and incremented otherwise.
The job converges at the write-back that brings the counter to M.
Rows issued after that row are discarded at their write-back: they write neither posterior, message nor decision.
The decisions then satisfy every row.

Without convergence the job stops after its maximum number of iterations, or at the deadline (see Scheduler).
The job's decisions are final at its stop, which is the converging row's write-back, or the last write-back of a job that does not converge.
From the stop, a syndrome pass over all M rows gives the final syndrome weight (the number of unsatisfied rows), and the information symbols are packed for output.
A converged job does not wait for the discarded rows to drain, so its output can leave up to L_row earlier than its status, which needs the scheduler's count of kept rows.
Converged is reported only with weight 0.
Iterations used is the iteration in which the converging row wrote back, counting from 1, or the number of iterations run, where an iteration that a deadline cut part way through counts.

Row timing
----------

Every stage of a row pipeline takes a new row every T_row = n_m + 2 cycles and has a fixed latency.
The latencies depend on the field and on the dc_max of the table header (word 3), which may exceed the weight of every row.
They never depend on data, and every row of a job has the same latency L_row.
A row issued in cycle t writes back (its posterior reaches its bank's write buffer and its busy bits clear) in cycle t + L_row.

==================  ====================================  ================
Stage               Latency, cycles                        Unit
==================  ====================================  ================
Fetch               FETCH_LAT = 12                         pipeline
VNU front           n_m + 12                               irb_vnu_front
Check node          8 (dc_max - 3) + n_m + 12              irb_cnu
VNU back            n_m + 10                               irb_vnu_back
Write               WRITE_LAT = 2                          pipeline
==================  ====================================  ================

``L_row = 3 n_m + 48 + 8 (dc_max - 3)``, given by ``irb_pkg::l_row_of``.
A unit that is faster pads to its latency, because the planner and the model count on it.

In the fetch, each lane reads the edge's old message from its own edge RAM eight cycles after the issue.
Each lane registers its own read enable and address a cycle before that read, and only a lane below the row's degree reads.
The copies then differ, so synthesis keeps one per lane, and no single enable selects the address of every lane's macros.
A lane at or above the degree keeps its last read, which no stage uses.

=========  ==========  ======  =====  ==============
Field      dc_max      T_row   L_row  L_row budget
=========  ==========  ======  =====  ==============
GF(64)     4           18      104    110
GF(64)     6           18      120
GF(64)     8           18      136    150
GF(256)    4           26      128    150
GF(256)    8           26      160    200
=========  ==========  ======  =====  ==============

Scheduler
---------

The scheduler holds two decoding contexts and one issuer.
Context 0 takes bulk decode jobs and context 1 takes urgent decode jobs.
Each context keeps its own job in the scheduler: table slot, code parameters, offset o, maximum iterations, deadline, the position and iteration of its next row, its busy and touched bits, its count of rows in flight, its stop state and its own planner.
The issuer works for one context at a time, the *active* context, and the other context's job waits or is suspended with its state intact.
The posterior store, the edge memories, the sample buffer and the decision store are already held per context, so nothing else changes at a switch.

The pipelines only ever hold rows of one context.
The issuer stays with a job until its last write-back, and it leaves a job with rows in flight only through a flush (see Flush), which drops them.
Every row in flight therefore has the same L_row, and write-backs come in issue order.

Row binding
  The row at position i of the order (0 to M - 1) runs on pipeline ``(i + o) mod P`` for the job's whole life.
  The pipeline's edge memory keeps that row's messages, so the binding also holds across a suspension.
  A job launched while every channel list generator is idle takes the offset given with its start (irb_core gives 0).
  A job launched while a generator is still busy takes the pipeline after the one that was announced last, which is the pipeline whose generator frees first.

Issue rule
  Rows of the active context issue strictly in order, iteration after iteration, at most one per cycle.
  A row may issue in cycle t when its pipeline took its previous row at t - T_row or earlier and every column of the row has had its previous writer's write-back at or before t.
  It issues in the first such cycle.
  Busy bits per context and column are set at issue and cleared at write-back.
  The scheduler clears them, and counts its rows in flight down, from its own record of the rows in flight, not from the pipelines' write-back ports.
  Rows write back in issue order, at most one per cycle, exactly L_row after their issue, so the record gives the next write-back and its columns a cycle ahead and no port-to-port path runs through the interlock or the stop.
  An assertion compares the record with the write-back ports.

Issue-side end and stop
  A job's issue side ends when it issues the last row of its last iteration, or when the deadline check cuts it at an iteration boundary (see Deadline).
  No row issues after that, but the job stays active and keeps its rows in flight.
  It stops at its last write-back, and the issuer then leaves it.
  A converging write-back stops the job two cycles later (see Flush), and a deadline cut of a job that waits or is suspended, which has no row in flight, stops it at once.

Launch
  A job starts issuing with a *launch*, either when it is started or when it resumes after a suspension.
  A launch begins at its next row (position 0 of iteration 1 for a new job).
  The launch cycle is the cycle of ``o_launch_valid``, and the launch row issues exactly ``1 + START_LAT`` cycles after it, with ``START_LAT = n_m + 16``.
  The launch cycle is the first cycle in which all of these hold:

  * the context is chosen by the issuer (see Preemption) and its go has been seen,
  * the plan of the iteration that holds the next row is ready (see Planner), or the job has not launched since its start and the launch fits its deadline on the slot's span (see Deadline),
  * for a job that resumes in mid-iteration before its last iteration, the plan of the iteration after that one is ready as well, because the rest of its launch iteration can be too short for the planner to catch up,
  * no row of either context is in flight,
  * the launch cycle is at least f + 2 for the last flush f, so its first announcement comes at f + 3 or later,
  * the launch row is in the issuer's head register, and at least ``min(P, launch rows)`` of the rows to announce are queued or on their way from the table (the head counts),
  * the channel list generators can take the launch's announcements on time (see Channel list preparation).

  A row whose table read is on its way at the launch is queued before its announcement, and the rest of a launch's rows reach the queue one per cycle, because the issuer's table reads go first while it launches, long before their announcements T_row later.

Channel list preparation
  A column's channel list is needed only at its first touch, but the generator (CHAN_LAT = n_m + 20) is too slow to start at issue.
  The scheduler therefore announces every row of a job's first iteration ahead of its issue (a *prepare* event, at most one per cycle, in row order).
  A launch in iteration 1 announces the next ``min(2P, rows left in iteration 1)`` rows, the row k places after the launch row ``1 + (k div P) * T_row + (k mod P)`` cycles after the launch cycle.
  A later row becomes due for its announcement in the cycle in which the row 2P before it issues.
  At a prepare event the row's pipeline reads the row's samples from the sample buffer (one bank per lane, so prepare reads never meet) and starts its lane generators five cycles later, and the lists wait in a two-row queue per pipeline until the row is fetched.
  A pipeline's generators take a new row at most every T_row, and every prepare event starts them at once.
  A due announcement therefore waits in the scheduler, one per pipeline, until its pipeline's generators are free, which is T_row after that pipeline's previous announcement, and it is made no earlier than the cycle after the issue that made it due.
  Waiting announcements go out one per cycle, the one that became due first going first.
  In steady state an announcement waits up to ``2 T_row - START_LAT`` cycles, which still leaves the list ready at the fetch.
  A launch's own announcements must start at once, so the launch waits until the generator of every pipeline it announces to in its first P announcements is free by then.
  The table read, the sample read and the generator take n_m + 27 cycles and the fetch needs the list 11 cycles after issue, which gives START_LAT.

  When the issuer leaves a context without a flush, that context has announced nothing it has not issued: a job that stops has issued its whole first iteration, and a job left in its wait state has made no announcement.
  Every other leave flushes, and the flush drops the queued lists, the generators and the sample reads of every pipeline with the rows in flight.
  The rows are announced again by the launch that resumes the job.

Preemption
  An urgent job is *ready* from the cycle after its go until it stops.
  While an urgent job is ready, no bulk row issues, from the cycle after the go on.
  With the core's go of an urgent job in cycle g (``i_go_valid`` of irb_core), the issuer leaves context 0 in g + 1 and is on context 1 from g + 2, where it starts reading the urgent job's rows.
  When context 0 was launching or running at the leave, that leave flushes (f = g + 3), and context 0 rolls back to its kept row (see Flush).
  When it was still waiting for its launch, nothing of it is in flight and the leave does not flush.
  An urgent job that stops in the cycle after its go, because its deadline cuts it at once or it was started with a maximum of zero iterations, does not preempt: the issuer stays on context 0, which only misses that one cycle of issue, and nothing is flushed.
  The issuer chooses context 1 whenever its job is ready and context 0 otherwise, and it chooses a context only when that context's job has seen its go and has not stopped.
  Once the urgent job has stopped, the bulk job launches again at its kept row under the launch rules above, on the same pipeline binding.
  Layered decoding is sequential in the row order, a dropped row has changed no state, and no state is shared between the contexts, so the bulk job's decisions, iterations, syndrome weight, status and kept-row count are exactly those it has alone, except where its deadline cuts it.
  A new bulk job starts only when the previous one of context 0 is done, and the same holds for context 1.

Flush
  A row changes no state before its write-back cycle, so a row that has not written back can be dropped and issued again with a bit-identical result.
  A flush drops every row in flight at once, in every unit.
  irb_sched decides it in cycle d and raises ``o_flush`` in d + 1, and irb_core registers it once for each unit (every irb_pipe, irb_prep and irb_dec), so that every unit sees its ``i_flush`` in the *flush cycle* f = d + 2.
  irb_sched applies its own part in f as well.

  A row whose write-back is at or before f completes in full: posterior, edge messages, decisions, row check and run counter.
  A row whose write-back would come after f changes no state anywhere.
  From f + 3 on every unit is empty and takes issues, announcements and prepare events of any field and row weight, and the scheduler makes none of them before f + 3.

  A flush is decided in exactly two cases, and only when every row in flight may be dropped.

  1. At an urgent go, in the leave from context 0 (d = g + 1, f = g + 3) when context 0 was launching or running.
     Context 1 has no row in flight then, because an urgent job's last sample is held until the previous urgent job's stop.
  2. At a converging write-back in cycle w that leaves rows of the same job in flight.
     irb_dec reports the convergence in w + 1, and irb_sched registers the report, so the job stops in w + 2.
     The issuer can still issue a row of the job in w + 1.
     When the job then still has a row in flight after the write-back of w + 2, d = w + 2 and f = w + 4.
     The rows that write back in w + 1 to w + 4 are discarded at their write-back by irb_dec, and the rows behind them are dropped by the flush.
     The next job of that context, or the other context, can launch from f + 2 on.

  A request in a cycle from d + 1 to f of a flush already decided is served by that flush and raises no second one.
  At most one flush is therefore pending at a time.

  In cycle f the scheduler rolls back the job whose rows it drops, unless that job has converged.
  The *kept row* is the oldest row of the job that has not written back at f, which is the oldest entry of the write-back record after the write-back of cycle f (write-back after f), and which can lie in the previous iteration.
  When the record is empty, nothing is dropped and the kept row is the job's next row.
  From f + 1 on:

  ======================  =================================================================================
  State                   After the flush
  ======================  =================================================================================
  Next row                the kept row's position and iteration
  Rows in flight          0, and the write-back record is empty
  Busy bits               all clear
  Touched bits            a column whose first touch was a dropped row is untouched again
  Iterations used         the kept row's iteration, or one less when the kept row is at position 0
  Issued rows             less the dropped rows, so the kept-row count is that of the job alone
  Issue-side end          cleared when a row was dropped, together with a boundary cut
  Plan                    the planner starts over from the kept row in f + 1, when a row issued since the launch
  Generators              all free
  ======================  =================================================================================

  A dropped row that was a column's first touch makes the column untouched, so its replay fetches the channel list again, and the resume launch announces it.
  A job whose issue side had ended and whose last row wrote back at or before f stops in its last write-back as usual and is not rolled back.
  A converging write-back at or before f stops the job (converged), and a converging row after f is dropped and converges again at its replay.
  A converging write-back in f - 1 or f is seen only after the rollback, so the job is rolled back and then stops as it stands, and its kept-row count leaves out the rows that irb_dec discarded.
  A deadline cut at an iteration boundary before the flush is undone with the dropped rows, and the job's deadline is checked again while it is suspended and at its resume.

Urgent start path
  irb_host starts a decode job in the core when it dispatches the job to irb_harq, so the job's planner makes the plan of its first iteration (about M + 11 cycles) while the samples load, and the bound of its first iteration (the slot's span) is ready four cycles after the start.
  The core's go follows two cycles after irb_harq's go for the job.
  With the go in cycle g, the issuer is on context 1 from g + 2 and its row reads return from g + 4, one per cycle.
  The launch comes when the first row reaches the head register in g + 6, with four rows queued or on their way, which covers P on both builds and is later than the f + 2 of the flush, and the first row issues 1 + START_LAT later.
  This gives the first row in ``g + 7 + START_LAT`` on an idle context or behind a flushed bulk job, when the plan or the span is ready: g + 39 for GF(64) on both builds and g + 47 for GF(256) on the large build.
  A go in the cycle after the start comes before the span is ready, and until then the table port goes to the job's own planner first (see Planner), so the issuer's first read, the launch and the first row each come one cycle later, in ``g + 8 + START_LAT``.
  These figures are checked by ``dv/tests/unit/test_sched.py::preempt_replay`` on both builds (``make unit``).
  The samples of a job are in a few cycles after its last beat, once the engine's accumulator and load queues have emptied, because the engine takes a whole beat every cycle (see irb_harq).
  With the source and the core never stalling, irb_harq's go comes 6 or 7 cycles after the last memory or stream beat on both builds (``dv/tests/unit/test_harq.py::full_rate_intake``, ``make unit``).
  The figures at the ports are measured by ``dv/tests/top/test_latency.py::urgent_latency``, which writes them to ``build/measure/top_urgent_<build>.txt``.

  A job that fails in its sample stage after its start never gets its go.
  This happens on a read error on a sample or record beat, on STREAM_LENGTH and when a stream job's deadline passes before its last beat.
  irb_harq then reports the result without a go, and irb_host aborts the job in the core one cycle later, unless the core has not yet taken the start, in which case the ring withdraws it.
  The abort releases the context's scheduler job and planner without a status record, and the context takes its next start from the following cycle.
  The failed job's loaded sample and decision halves were never swapped in, so the next job's loads overwrite them.

  A context's next job is started only after the previous job's done.
  An urgent job queued behind another urgent job that converged can launch from f + 2 of that convergence's flush, and behind one that stopped at its maximum iterations or at its deadline from the cycle after its last write-back.

Resume
  When the active job stops in cycle s, or is left at a preemption in s, the issuer chooses the next context in the same cycle and reads its rows from s + 1, so the rows return from s + 3.
  A job that converges in its write-back of cycle w stops in s = w + 2.
  A bulk job resumes at the first cycle the launch rules allow after that, which is s + 5 when its plan is ready, and never before f + 2.

Iteration cost
  ``I_t`` is the issue cycle of the first row of iteration t.
  The cost of iteration t is ``I_{t+1} - I_t``.
  The last write-back of iteration t, ``W_t``, is the issue cycle of its last row plus L_row.
  The issue rule does not depend on data, so the costs of a job that runs alone depend only on the table, P, o and L_row.

Planner
  Each context has its own planner, which runs the issue rule in virtual time one iteration ahead of the issuer.
  A planner starts from a launch row with empty pipelines, at virtual cycle 0 for the launch row, and plans the rest of that iteration and then each next iteration once the issuer has started the one before.
  The planner of a new job starts when the job is started, so its first plan is usually made while the samples load.
  It needs about M + 11 cycles and shares the table port with the issuer, which reads first, except that a launch that waits for its plan lets its own planner read first.
  The issuer's read request is made from registers alone, because the issue and the leave are settled late in the cycle and the table port is an output of the unit.
  So a row that issues makes room in the issuer's queue only from the next cycle, and the issuer still reads in the cycle it leaves a context, a read that is then dropped.
  A new job that launches on its bound reports the plan of its first iteration after I_1, but always before the iteration's last row issues, because an iteration costs at least ceil(M/P) T_row.
  After a flush the planner of the job whose rows it dropped starts over from the kept row in f + 1, and no other planner starts over.
  Every launch has empty pipelines (no row of either context in flight) and free pipelines START_LAT later, so the empty-pipeline plan is exact, and an assertion compares the issued cost with the plan at every iteration boundary and at the last row of every iteration.

  The replay cost of a flush is what the planner counts for the resumed job.
  The rows that issued from the kept row's first issue i_k up to the go are lost, which is ``g + 1 - i_k`` cycles of issue and less than L_row, because the kept row writes back after f.
  The resume launch adds START_LAT before the kept row issues again, and the plan from the kept row with empty pipelines is never longer than the rest of the original schedule from i_k, because the issue rule only gets fewer constraints.
  One flush therefore costs the bulk job less than ``L_row + START_LAT`` cycles plus the wait of its resume launch (its rows queued and its plan ready).
  A resumed bulk job makes progress only when its kept row writes back before the next flush, that is, when the next urgent go comes at least ``START_LAT + L_row - 2`` cycles after its resume launch.

Deadline
  Deadlines are absolute cycle times on the timestamp counter, compared modulo 2^32, and a deadline of zero means none.
  Before iteration t starts, it starts only if its planned ``W_t`` is no later than the deadline.
  A job that waits to launch or to resume is checked in every cycle from the cycle after its go, whichever context the issuer is on, and it has no row in flight then, so a cut never meets one of its write-backs.
  It is cut in the first cycle in which a launch in that cycle would have the last write-back of its launch row's iteration, ``now + 1 + START_LAT + W``, later than the deadline.
  W is the plan of the launch row once that plan is ready. Before that, W is the slot's span while the job's next row is position 0 of iteration 1, and L_row otherwise, because no plan is shorter than L_row.

  irb_code gives the scheduler each slot's *span* (``i_slot_span``), the exact ``W_1 - I_1`` of the empty-pipeline plan from position 0, which is the same for every offset, computed when the table loads.
  The span serves a new job and a job whose flush dropped every row it had issued.
  The scheduler makes the cut's check on the span in the start cycle from the start ports, so it holds from the cycle after the start.
  A job that has not launched since its start may also launch on the span, from four cycles after its start, when ``now + 1 + START_LAT + span`` is no later than its deadline (or it has none).
  Any other suspended job is cut on L_row until its new plan is ready.
  That cut can come later than the one on the plan would, but not after the deadline, because the flush came before the write-back of a dropped row, which was planned no later than the deadline.
  The core must give a go only in a cycle before the job's deadline (interface specification, Deadlines of waiting jobs), and then a job cut before it launches stops in its deadline's cycle at the latest.
  For example, on the small build an urgent job of C64[142,71] (span 734) that is started with its go in cycle s and has its deadline in s + 5 is cut in s + 1, where a launch would write back last in s + 768.

  A job that is cut stops there with the deadline-cut status, and irb_dec runs its syndrome pass and packs its decisions from its own context while the other context decodes.
  A job cut at an iteration boundary stops at its last write-back, and a job cut before its first launch completes with zero iterations and the channel hard decisions.
  A job started with a maximum of zero iterations stops at its go, because its result is the channel hard decisions, which are complete only then.

Start and status
  irb_core accepts a start for a context when that context's scheduler has no job, which is from the cycle after its previous job's done.
  irb_core passes the go of a job to irb_sched in the same cycle g, and irb_sched holds it in a flip-flop per context from g + 1 until the context's next start.
  Everything that waits for the go (the ready job, the choice of the issuer, the launch, the issue and the stop of a job with zero iterations) sees it from g + 1.
  The flip-flop is in irb_sched and not in irb_core because the go reaches the issue, the leave and the launch and table outputs within one cycle, and from an input port that path would have only 40 % of the period (see Synthesis and timing).
  A job that has been started and has not had its go can be aborted (``i_abort``, one bit per context), for example when its sample stage fails.
  The abort clears the context's job and planner without a done record, and the context takes a new start from the next cycle.
  The new job can then load, decode and be packed while the previous job's status waits on the status port.
  irb_core keeps the kept-row count and the timestamps of two jobs per context, and the statuses of a context leave in job order.
  A third job's done waits until the oldest status of its context has been taken, so no record is overwritten.

  The start, go and abort ports of irb_sched obey these rules, which irb_core keeps and assertions in irb_sched check:

  ==================  =====  ==================  =====================================================================
  Port                Dir    Type                Meaning
  ==================  =====  ==================  =====================================================================
  ``i_start_valid``   in     logic               start of a job on ``i_start_ctx``, taken when ``o_start_ready`` of that context is high
  ``o_start_ready``   out    logic [CTX_N]       the context has no job
  ``i_go_valid``      in     logic               go of the job on ``i_go_ctx``, a one-cycle pulse
  ``i_go_ctx``        in     ctx_t               context of the go
  ``i_abort``         in     logic [CTX_N]       release of the context's job, a one-cycle pulse
  ==================  =====  ==================  =====================================================================

  A go is given once per started job, in the cycle of its start or later, and never for a context without a job or whose job has had its go.
  A go in the cycle of its context's start belongs to that start.
  An abort is given only for a context whose job has been started and has had no go, and never in the cycle of a start or a go of that context.

======================  ================================================================
Quantity                Value
======================  ================================================================
START_LAT               n_m + 16: 32 for GF(64), 40 for GF(256)
Preemption point        no bulk row issues from the cycle after the urgent go g
Flush at a go           decided in g + 1, ``o_flush`` in g + 2, flush cycle f = g + 3
Flush at convergence    decided in w + 2, ``o_flush`` in w + 3, f = w + 4 (w: converging write-back)
After a flush           first announcement at f + 3 or later, launch at f + 2 or later
Planning                starts at the job's start, about M + 11 cycles
Launch bound            the slot's span ``W_1 - I_1`` from irb_code, for a new job's first iteration
Deadline cut            first cycle from the go + 1 with ``now + 1 + START_LAT + W`` later than the deadline
W of the cut            the launch row's plan, before it the span at position 0 of iteration 1, else L_row
======================  ================================================================

Unit contracts
--------------

Each unit below has one clock ``i_clk`` and a synchronous active-low reset ``i_rst_n``.
Most units also gate their valid and ready outputs with ``i_rst_n``, so that these are low throughout reset.
irb_harq and irb_host do not, because in units of their size the reset reaches those gates only through the buffer chain that synthesis puts on the reset net, which left them below the floor of ``make synth`` (see Slack floor).
irb_harq's valids come from state that the reset clears, so they are low from the first edge in reset, and every receiver is reset at that same edge.
irb_top_host gates irb_host's ports on the block's interface, so the block's outputs are still low throughout reset (interface specification, Reset).
Latencies count from the cycle in which ``i_valid`` is high to the cycle in which ``o_valid`` is high.

Flush
~~~~~

The stage units (irb_chan, irb_vnu_front, irb_cnu with every ECN in it, irb_vnu_back) and irb_pipe, irb_prep and irb_dec also take ``i_flush``, a one-cycle pulse that every one of them sees in the same cycle f.
A flush clears a unit's valid and sequencing state at the end of cycle f, like a synchronous reset of those registers, so it is a clear of flip-flops and never a path through the datapath.
An output in cycle f still leaves, and nothing of a row that was in the unit at f leaves after it.
No input comes in f + 1 or f + 2, and from f + 3 on a unit takes rows of either field and any row weight, also less than T_row after a row it dropped.
Data registers, the ECN output banks and the list sorters keep what they hold, because the next row overwrites everything it reads.
Every unit instantiates ``irb_flush_check``, which asserts that no input comes in f + 1 and f + 2 and no output comes before a row entering in f + 3 could leave.
The T_row checks of the units restart at a flush.

The flush must come straight from a flip-flop, because each pipeline fans it out to a few hundred valid bits.
irb_core gives each unit its own copy.

In irb_pipe the flush empties the issue delay line, the row ring, the extrinsic ring's pointers, the check-node tap line, the fetch select and both write-back registers, along with every stage unit.
The write-back registers hold the rows that would write back in f + 1 and f + 2, so the last write-back before a flush is the one in f, and the edge memory and the posterior store see nothing of a dropped row.
The channel list generators, their queued lists and the announcement tags are emptied too, because at a flush every list on its way belongs to a dropped row or to an announcement that the scheduler drops with it.
irb_prep drops its prepare events, its held generator starts and its sample reads in flight.
The sample buffer still answers those reads, so irb_prep keeps its own valid bit beside each read and ignores data that arrives without one.

A row's decisions reach irb_dec WRITE_LAT cycles before its write-back, so at a flush irb_dec already holds the decisions of the two rows that would write back in f + 1 and f + 2.
It drops their row checks, which would otherwise update the run counter and the decision store in those cycles.
The row check of the row writing back in f completes.

irb_gf_mul
~~~~~~~~~~

A pipelined multiplier in the job's field with latency ``GF_MUL_LAT`` = 2.

===========  =====  ===========  =======================================
Port         Dir    Type         Meaning
===========  =====  ===========  =======================================
i_clk        in     logic
i_field      in     field_e      field of the operands
i_a, i_b     in     sym_t        operands (upper bits zero for GF(64))
o_p          out    sym_t        product, two cycles later
===========  =====  ===========  =======================================

irb_prep
~~~~~~~~

irb_prep turns the scheduler's prepare events into generator starts.
For each event it reads the row's samples from the sample buffer, gives every lane the constants of its symbol's receive count, and starts the generators of the row's pipeline five cycles after the event.
It holds one set of channel constants per context, the ``CHAN_PARS`` (16) entries of the job's table slot for the job's modulation, indexed by receive count.
irb_core picks that set from irb_code's slot tables at every launch and writes it in the cycle after, so the unit never sees the other slots or modulations.

================  ===  =========================================  ==============================================================
Port              Dir  Type                                       Meaning
================  ===  =========================================  ==============================================================
i_flush           in   logic                                      drop every event, sample read and held start (see Flush)
i_start_valid     in   logic                                      launch of a job (``o_launch_valid`` of irb_sched)
i_start_ctx       in   ctx_t                                      context of the launch
i_start_field     in   field_e                                    field of the launched job, which sets the T_row spacing
i_start_mod       in   mod_e                                      modulation of the launched job, held per context
i_chan_valid      in   logic                                      write one context's set of channel constants
i_chan_ctx        in   ctx_t                                      context written
i_chan            in   ``chan_par_t [CHAN_PARS-1:0]``             dmax and reciprocal of the job's slot and modulation, by count
i_prep_valid      in   logic                                      prepare event
i_prep_pipe       in   pipe_t                                     pipeline of the row
i_prep_ctx        in   ctx_t                                      context of the row
i_prep_row        in   row_t                                      the row, passed on to the sample buffer
o_smp_rd_valid    out  logic                                      sample read, one cycle after the event
o_smp_rd_ctx      out  ctx_t
o_smp_rd_row      out  row_t
i_smp_rd_valid    in   logic                                      samples back, three cycles after the read
i_smp_rd_samples  in   ``sym_samples_t [DC_MAX-1:0]``             sums, count and shortened flag of every lane
o_pipe_valid      out  ``logic [PIPES-1:0]``                      generator start, five cycles after the event
o_samples         out  ``sym_samples_t [PIPES-1:0][DC_MAX-1:0]``  each lane's samples, held until the pipeline's next start
o_par             out  ``chan_par_t [PIPES-1:0][DC_MAX-1:0]``     each lane's constants, entry ``count`` of the context's set
o_mod             out  ``mod_e [PIPES-1:0]``                      modulation of the row's context
================  ===  =========================================  ==============================================================

With a prepare event in cycle P, the sample read leaves in P + 1, the samples arrive in P + 4, and the lane outputs change at the end of that cycle, with ``o_pipe_valid`` high in P + 5.
The scheduler announces a row to a pipeline only once its generators are free, so a start never waits, and irb_prep still keeps T_row between two starts of one pipeline.

Constants
  The sets are written only through ``i_chan_valid`` and are read when the samples arrive.
  An event of context c in cycle P uses the set last written for c in a cycle up to and including P.
  A write for c in P + 1 to P + 3 would reach that event's lookup, so it is not allowed (asserted by ``a_chan_quiet``).
  A launch of c (``i_start_valid``) makes c's set stale until its next write, which may come in the same cycle, and an event of c that arrives with a stale set fails ``a_chan_ready``.
  Both sets are stale after a reset.
  A flush leaves them as they are, because every launch writes its own set again.
  The modulation is still taken at the launch itself, into a per-context register, and the field sets the start spacing of every pipeline from the launch on.

Pick in irb_core
  irb_core registers the launch context's set every cycle: it selects the slot (``job_slot_r``) among the four of ``i_slot_chan`` and ``i_slot_chan_qam`` and then the modulation (``job_mod_r``), 16 entries of ``chan_par_t`` wide.
  With the launch in cycle L, that register holds the launched job's set in L + 1, when irb_core raises ``i_chan_valid`` with the launch context.
  The launch's first prepare event is in L + 1 as well (see Channel list preparation), so the set is written in the cycle of the first event that uses it and is read at its arrival in L + 5.
  A bulk job that resumes after a preemption launches again and gets its set again, equal to the first one because a slot is never loaded while a job that uses it runs, and the urgent job in between writes only context 1's set.
  irb_prep takes the pick once per launch instead of reading the tables for every row, which keeps the two slot tables (8,064 bits in the large build) out of its ports.

With 42-bit constants (``RECIP_W`` = 17), irb_prep has 5,867 port bits in the large build, against 7,875 at release 1.0, which had no QAM constants, and 13,261 when it took every slot's constants of all three modulations.
The pick register in irb_core and the two sets in irb_prep are 2,016 flip-flops.

irb_chan
~~~~~~~~

One lane's channel list generator.
It accepts a symbol at most every T_row cycles and answers ``CHAN_LAT = n_m + 20`` cycles later.

===========  =====  ===============  ==============================================
Port         Dir    Type             Meaning
===========  =====  ===============  ==============================================
i_flush      in     logic            drop every symbol in flight
i_valid      in     logic            start a symbol
i_field      in     field_e
i_mod        in     mod_e            modulation of the symbol's job
i_samples    in     sym_samples_t    sums, count and shortened flag
i_par        in     chan_par_t       dmax_k,b and recip_k,b for the symbol's modulation and count
o_valid      out    logic
o_list       out    list_t           normalized channel list
o_hd         out    sym_t            hard decision
===========  =====  ===============  ==============================================

irb_prep gives each generator the job's modulation and the constants of its modulation and its symbol's receive count (see irb_prep), and irb_pipe hands both to every lane's generator with ``i_valid``.

The generator is a chain of SYM_W merge stages (``irb_chan_merge``) between a front that ranks the steps and a back end that gives each candidate its distance, possibility and value.
For BPSK stage r merges its input with a copy that flips the bit of rank r.
A QAM symbol uses the last D stages, dimension rank s in stage SYM_W - D + s, and the stages ahead of them pass its stream through with every copy empty.
So a stage has two copies, or four or eight where a QAM symbol can reach it.

=======  ===========  ===========  ===========
Build    Two copies   Four copies  Eight copies
=======  ===========  ===========  ===========
Small    stages 0-2   stage 3      stages 4-5
Large    stages 0-3   stages 4-5   stages 6-7
=======  ===========  ===========  ===========

A stage keeps its input in a buffer and one head per copy into it.
Every pair of head candidates is compared at once and the pick is one-hot, so at eight copies the pick is still one comparator deep and the stage still passes one candidate a cycle.
Copy r takes an entry only after every lower copy has taken it, because the step costs grow with the rank and a tie goes to the lower copy.
So every head is at or behind the input as in the two-way stage, and the head of copy r reads only the first ``(NM_MAX + 1) / (r + 1) + 1`` cells of the buffer.

``irb_chan_qam`` ranks the levels and the dimensions of a QAM symbol from its registered sums, one pipeline step a cycle.
It forms ``k A_b t`` for t = 1 to 7 and the offsets ``Y[d] - k A_b t`` for t = -7 to 7, whose signs give the nearest level and the rank of every level (a level below L comes first when Y is at or below their midpoint).
The merge stages carry the excess cost divided by ``4 k A_b``, which is ``|L* - L| |Y[d] - k A_b (L* + L - 2^b + 1)|``, an integer of at most 7 x 2,048, so a sum over the dimensions fits in 16 bits.
The back end multiplies the sum by k for BPSK and by 3 k for QAM and shifts it left by 7, 5 (16-QAM) or 4 (64-QAM), adds the nearest-level distance and clips the exact 27-bit result at ``dmax_k,b``.
The margin ``dmax_k,b - d(x)`` (25 bits) is then multiplied by the 19-bit reciprocal in two partial products, one with its upper 10 bits and one with its lower 9, which are registered and added in the next cycle.
Bits 24 and up of the sum give ``L(x)``.
The split keeps each product within one cycle at 450 MHz.
``L(x)`` never exceeds 2^p - 1, and an assertion holds it to the field's VMAX.
The nearest-level terms ``Y[d] - k A_b a*`` go through the serial squarer of the BPSK distance from cycle 5 after ``i_valid``.
The steps are ready 7 cycles after ``i_valid`` and the first QAM stage takes its step 12 - D cycles after it, so the stream and the back end keep the BPSK timing and ``CHAN_LAT`` for every modulation.

irb_vnu_front
~~~~~~~~~~~~~

One lane of the VNU front, latency n_m + 12, a new edge every T_row cycles.

===========  =====  ===========  ==============================================
Port         Dir    Type         Meaning
===========  =====  ===========  ==============================================
i_flush      in     logic        drop every edge in flight
i_valid      in     logic        an edge enters
i_field      in     field_e
i_post       in     list_t       posterior, or channel list on first touch
i_old        in     list_t       old check message (empty in iteration 1)
i_h          in     sym_t        edge coefficient
i_offset     in     offset_t     mu offset c
o_valid      out    logic
o_trunc      out    list_t       truncated permuted extrinsic, to the CNU
o_ext        out    list_t       full extrinsic, unpermuted, to the FIFO
===========  =====  ===========  ==============================================

irb_cnu
~~~~~~~

The check node of one pipeline, latency ``cnu_lat_of(field, dc_max)``, a new row every T_row cycles.
``i_dc_max`` is the dc_max of the table header, which may exceed the weight of every row, and it stays constant during a job.

===========  =====  =======================  ==================================
Port         Dir    Type                     Meaning
===========  =====  =======================  ==================================
i_flush      in     logic                    drop every row in flight
i_valid      in     logic                    a row enters
i_field      in     field_e
i_dc         in     dc_t                     row weight, 3 to DC_MAX
i_dc_max     in     dc_t                     dc_max of the table header
i_scale      in     scale_t                  s of the s/32 scaling
i_lists      in     list_t [DC_MAX]          U_0 to U_{d_c-1} on lanes 0 up
o_valid      out    logic
o_lists      out    list_t [DC_MAX]          scaled O_0 to O_{d_c-1}
===========  =====  =======================  ==================================

irb_vnu_back
~~~~~~~~~~~~

One lane of the VNU back, latency n_m + 10, a new edge every T_row cycles.

===========  =====  ===========  ==============================================
Port         Dir    Type         Meaning
===========  =====  ===========  ==============================================
i_flush      in     logic        drop every edge in flight
i_valid      in     logic
i_field      in     field_e
i_ext        in     list_t       full extrinsic from the FIFO
i_msg        in     list_t       check node output for the lane
i_hinv       in     sym_t        inverse edge coefficient
o_valid      out    logic
o_post       out    list_t       new posterior
o_msg        out    list_t       new message, unpermuted, for the edge memory
o_dec        out    sym_t        decision
===========  =====  ===========  ==============================================

Decision store
~~~~~~~~~~~~~~

irb_dec keeps each context's decisions in flip-flops indexed by column, in two halves of N_MAX symbols (4,608 bits on the small build and 12,288 on the large build in all).
One half belongs to the running job and the other is loaded with the next job's channel hard decisions.

===================  =====================================================================
Port of the store    Use
===================  =====================================================================
Hard decisions       INIT_LANES (3) column writes per cycle into a context's load half
Row write-back       DC_MAX column writes of one kept row, in its write-back cycle
Syndrome pass        a whole half, read by irb_dec_pass
Packer               a whole half, read by irb_dec_pack
===================  =====================================================================

The row check also needs each column's decision from before the row, and there is no read port for it.
The pipeline takes that decision from the posterior the row reads at its fetch select: 0 when the posterior's floor is VMAX and its first symbol otherwise, which is how the VNU back decides.
The column interlock makes the fetch read the posterior of the column's previous writer, so this is the decision that writer stored.
At a first touch the posterior is the channel list, whose decision is the channel hard decision that the store was loaded with, and an assertion in irb_pipe checks this on every generated list.
Each pipeline keeps the previous decisions in a ring of eight rows of DC_MAX symbols until the row's decision output and sends them to irb_dec with the new ones.
A row that a flush drops has written neither posterior nor decision, so its replay reads the same ones again.

The store stays in flip-flops because the passes read a whole half and a kept row writes DC_MAX arbitrary columns in one cycle.
A RAM would need a bank per lane and a column-to-bank map for the pass and the packer.

RAM wrappers
~~~~~~~~~~~~

``irb_ram_sp`` is a single-port RAM with a fixed read latency of ``RD_LAT`` = 2 and a write buffer of ``WBUF_DEPTH`` entries that drains on cycles without a read and forwards to reads of the same address.
Reads always win the port.
A read returns the newest data written to its address in the same cycle or earlier, from the write buffer where the array does not hold it yet.
An assertion fails when the write buffer overflows.
Arrays over 4,096 bits map onto the ASAP7 fakeram macros, and smaller ones onto flip-flops.

``irb_ram_1r1w`` takes one read and one write in every cycle, at any two addresses.
A read returns its word in the second cycle after ``i_rd_en`` (``RD_LAT`` = 2), and ``o_rd_data`` then holds that word until the next read returns.
A read in the same cycle as a write to its address returns the old word, and a read one cycle later returns the new one, so a caller that needs the word written in the read's own cycle forwards it itself.
The wrapper is built from the platform's register-file macros when their tiling takes less area than flip-flops, counting a flip-flop bit at 0.5 um2 with its share of the write enables and the read multiplexer and every macro with its 2 um placement halo.
It picks the macro whose tiling in depth and width is smallest, and smaller arrays are ``irb_ram_ff`` behind two read registers, which gives them the same latency and the same old-word rule.
For example, 32 x 46 bits is one 32x46 macro, 128 x 128 bits two 128x64 macros side by side, 200 x 100 bits a 2 x 2 tiling of 128x64 macros and 8 x 16 bits flip-flops.
Assertions check that the enables are never unknown after reset and that an enabled port has a known address below DEPTH.

=======================  ======  ===========  ===============================
Macro                    Words   Width        Area with halo (um2)
=======================  ======  ===========  ===============================
fakeregfile_32x46        32      46           210
fakeregfile_64x64        64      64           396
fakeregfile_128x64       128     64           465
=======================  ======  ===========  ===============================

The macros have a read clock and a write clock, both tied to ``i_clk``, and a write mask, tied high.
Their simulation models in ``rtl/models`` are our own, because the platform's Verilog model ORs the written word into the old one, and the synthesis flow takes the LEF and Liberty views listed in ``syn/config.mk`` instead of the models.
The macro catalogues of both wrappers and the rule that picks a macro are constant functions of ``irb_ram_pkg``, which ``irb_ram_sp`` reaches through ``irb_ram_array``.

``irb_ram_array`` is the array under ``irb_ram_sp`` without its write buffer and output register: one access per cycle (``i_en``, with ``i_we`` for a write), and a read returns its word in the next cycle.
It is used on its own only where reads and writes never meet, as in irb_code's row memories (see irb_code row reads).

irb_code row reads
~~~~~~~~~~~~~~~~~~

Each table slot keeps its rows in one ``irb_ram_array``, read by the scheduler's table port (``i_tab_req``, ``i_tab_slot``, ``i_tab_pos``) and by the pass port that irb_code_arb shares between the syndrome pass and irb_enc.
Both ports take their requests into registers, and the row memory is read in the next cycle from those registers alone.
The memory's output, picked by slot, drives ``o_tab_row`` and ``o_tab_cols`` in the cycle after that read, so a table row still arrives two cycles after its request and no input of either port reaches the memory or an output in its own cycle.

The scheduler's reads always win the memory.
A pass request is acknowledged when the pass hold, a register for one request, is empty or is being read, so ``o_pass_ack`` depends only on ``i_pass_req`` and on flip-flops.
The hold is read in the first cycle in which the registered table request is not for its slot, and its row comes with ``o_pass_rvalid`` in the next cycle.
Rows come back in ack order, and irb_code_arb keeps the owners of the at most two acknowledged rows that have not come back and hands each row to its owner.

A pass read that meets no table read of its slot gets its row two cycles after its ack, as a table read does.
One that meets table reads is acknowledged at once and waits in the hold, and its row comes in the same cycle as it would if the ack had waited for the slot to be free.
For example, with the scheduler reading the pass's slot in cycles 10 to 12 and a pass request from cycle 10 on, the request is acknowledged in 10, the hold is read in 14 and the row comes in 15.
A port that held back its ack until the slot was free would acknowledge in 13 and give the row in 15 as well.
With both clients of irb_code_arb waiting, the client picked at the ack can differ from the one picked when the slot frees, so the two clients' rows can come in the other order.

Loader writes go straight to the array.
Reads of the slot being loaded are dropped, so a write never meets a read and the row memories need no write buffer.

irb_dma buffers
~~~~~~~~~~~~~~~

The read engine keeps its eight 16-beat slots in one ``irb_ram_1r1w`` of 128 x 128 bits (two 128x64 macros).
R beats are written from the capture stage, and the drain reads the buffer in the cycle it picks a beat, so the word arrives for the realignment stage two cycles later.
A beat is picked only from the cycle after its write, so the drain never meets the write of its own beat.

Each write queue keeps its 32 beats of data and strobes in one ``irb_ram_1r1w`` of 32 x 144 bits (four 32x46 macros) and a head of three registers, from which the write channel takes a beat every cycle.
A stored beat goes straight into the head when the RAM holds no older beat and the head has room, so a burst can be committed to the write channel in the cycle after its last beat is stored, with its first beat already in the head.
Other beats wait in the RAM and are read into the head in order as soon as a head entry frees, and three entries cover the two cycles of the read, so W never waits for a beat of a burst it has started.
The queue still counts every stored beat against its 32, so the RAM never overflows.
``dv/tests/unit/test_dma.py::buffers_at_empty_and_full`` checks the empty figures (a lone R beat reaches its client 6 cycles after its R handshake, and a write's first W beat follows its last client word by 3 cycles) and the full ones (each write queue takes 32 beats with W held, a drained queue gives W a beat every cycle, and a full read buffer hands over a beat every cycle).

Each write client port has a buffer for one request in front of its queue, and ``o_wr_req_ready`` of the port is high exactly when that buffer is empty, so the ready leaves from a flip-flop and no client's valid reaches it.
A port therefore takes a request as soon as it is offered and its previous request has started, also while the queue is still busy with another request.
The queue arbitrates round robin over the buffered requests and, for ports with an empty buffer, the requests offered at the port, so a request that the idle queue picks in the cycle it is offered starts at once without being stored.
A request starts in the same cycle as it did when the ready came from the arbiter, and only the handshake at the client port can come earlier.
``o_wr_idle`` counts a request from its handshake, so it goes low while the request waits in the buffer.

Encoding
--------

Columns 0 to K - 1 are information symbols and column K + r is the parity symbol of staircase position r (r = 0 to M - 1), where the table's natural row index is the staircase position.
Row r contains parity column K + r, and row r + 1 contains it too when r < M - 1.
With ``s_r`` the sum of h * c over the information edges of row r and ``g_r``, ``f_r`` the coefficients of columns K + r - 1 and K + r in row r:
``p_0 = s_0 * f_0^-1`` and ``p_r = (s_r + g_r * p_{r-1}) * f_r^-1``.

Rate matching
-------------

Rate matching works on whole symbols.
A job gives the shortening S (0 to K - 1), the number of punctured parity symbols Pn (0 to M - 1), the redundancy version rv (0 to 3) and the number of transmitted symbols E (1 or more).

* The shortened symbols are the last S information columns, K - S to K - 1. They are zero and are not sent.
* The punctured symbols are the last Pn parity columns, N - Pn to N - 1. They are never sent.
* The circular buffer is columns 0 to K - S - 1 followed by columns K to N - Pn - 1, so its length is ``Ncb = K - S + M - Pn``.
* Redundancy version rv starts at ``start = floor(rv * Ncb / 4)``, and transmitted symbol t (0 to E - 1) is buffer entry ``(start + t) mod Ncb``. When E exceeds Ncb the transmission wraps, which repeats symbols.
* Each transmitted symbol gives m bits, bit 0 first, so the output has E * m bits, packed into bytes least significant bit first.

De-rate-matching takes E * D signed 8-bit samples in the same order, where D is m for BPSK and the dimension count of Symbol-level demapping for QAM.
Sample t * D + d adds to sum d of the symbol that transmitted symbol t carries, and every transmitted symbol adds 1 to its receive count.
For BPSK, sum i is the sum of code bit i.
When the job combines with a stored HARQ process, the sums and counts start from the process's record, otherwise from zero.
BPSK sums saturate to -512 and 511 after every addition and counts saturate at 15.
QAM sums are 12 bits wide and a QAM transmission of a symbol whose count is 15 adds nothing (Symbol-level demapping).
A shortened symbol is flagged as shortened, and a symbol with count 0 is treated as punctured.
The HARQ process record of a symbol is 64 bits for GF(64) (sum i in bits 10i + 9 to 10i, the count in bits 63 to 60) and 128 bits for GF(256) (sums in bits 79 to 0, the count in bits 83 to 80, the rest zero).
A QAM record keeps the count in the same place and sum d in bits 12d + 11 to 12d, with the bits above the last sum zero.

The encoder and irb_harq take these rules from one place, so they cannot disagree.
``irb_rm_seq`` walks the circular buffer and gives the column of every transmitted symbol, and the package ``irb_rm_pkg`` holds the column function, the FIELD checks on S, PN and E (DETAIL 1 to 3, in that order) and the layout of a stored HARQ record.

irb_harq
~~~~~~~~

irb_harq has one de-rate-matching engine per decoding context.
Bulk decode jobs go to engine 0 and urgent ones to engine 1, so an urgent job never waits behind a bulk job's sample read or HARQ write-back.
Each engine owns its running sums and counts (N_MAX records in four RAM banks), one read client and one write client of irb_dma.
Engine 0 reads on ARID 2 and writes through the bulk queue, and engine 1 reads on ARID 4 and writes through the urgent queue.

An engine runs a job in these steps:

1. It checks the job (FIELD, then LENGTH) and ends it at once when a check fails.
2. It waits until the core can take hard decisions for the context, and a job that combines then requests its stored HARQ record.
3. It sweeps the column map of irb_code and writes every column to the core with its starting record (the stored record or zero) and the column's place in the core's sample buffer.
4. It takes the samples, from memory or from the input stream, up to three transmitted symbols per cycle (``SMP_LANES``), adds each into its column's record and writes the column to the core again. The core keeps the last write of a column.
5. Once every write has reached the core it asserts ``o_go`` for the context.
6. With HARQ_EN it writes all N records back, and it reports the result after the last write's B response.

The engines share four ports, and engine 1 wins each of them.

==================  ==================================================================
Shared port         Arbitration
==================  ==================================================================
column map          granted again every cycle, engine 1 first
core sample load    engine 1 first, and a write that is offered and not taken keeps its port
core hard decision  goes with the sample write of the same lanes
go and result       engine 1 first, and a result that is not taken keeps its port
==================  ==================================================================

irb_harq keeps the modulation state of the 16 HARQ processes for both engines, because a process can be written back by a bulk job and combined by an urgent one.
irb_host gives each job its process (``i_job_proc``) and MOD (``i_job_mod``), and a pulse per process for every accepted HARQ_BASE write (``i_harq_base_wr``).
An engine checks FIELD 8 and 9 in step 1 against the state of the job's process, and it updates that state in the cycle its write-back's last B response returns, which is before its result and so before the process lock is freed.
No two write-backs of one process can end together, because the lock keeps them apart.

The core can take the hard decisions of a context's next job unless both of the context's decision halves still hold a job, so an urgent job's stored record is usually requested on ARID 4 two cycles after the job arrives.
When both halves are in use, we hold the request back until one frees rather than let the response wait in irb_dma's read buffer, where it would hold read slots and the later ARID 4 reads behind it.
A stream job's packet is let in only after every record is in, in step 4.
TREADY is high only in step 4 of a stream job, and the beat that ends the packet (the beat with TLAST, or beat ``ceil(E D / 8)``) is held with TREADY low while ``i_strm_hold_last`` is high.
A packet whose TLAST comes early or late ends the job with STREAM_LENGTH, and the engine then takes the rest of the packet through TLAST.
irb_host raises ``i_expire`` for context 1 while the deadline of the stream job it has dispatched has passed.
When the engine sees it before the last beat of the packet is in, the job ends with MISSING_PACKET (DETAIL 2).
The engine still finishes the stored-record read and the column sweep of steps 1 to 3, so no read response is left in irb_dma, then leaves step 4 at once.
It reports the result as soon as its core writes have drained and only then takes the rest of the packet through TLAST without the hold, so the record does not wait for a slow packet.
The engine takes no new job until TLAST is in.
irb_host therefore passes the beats of a packet to irb_harq from its job's dispatch through TLAST, even when the job has ended, retired and left its window entry to a new job before then.
It keeps the dispatch with the packet rather than read it from the entry, and the entry's new job does not count as the packet's owner, so it is dispatched only with a packet of its own.
irb_host drains a packet itself, without counting a drop, only when its job ended before the dispatch.
Once the last beat is in, the engine ignores ``i_expire`` and runs the stream job to its end, with its go, its write-back under HARQ_EN and its result.
Whether the job decodes is left to irb_host, which drops the go of a job whose deadline is reached before the core has that go and ends the job with DEADLINE_PASSED (DETAIL 2), as it does for a memory job.
irb_host sees the TLAST handshake between itself and the engine and counts it as the job's last beat only once the engine has taken the job, because until then a TLAST that passes belongs to the rest of an earlier job's packet.

A memory job can also end at its deadline before its go, with DEADLINE_PASSED from irb_host (see the interface specification, Deadlines of waiting jobs).
irb_host then holds ``i_expire`` of the job's context high until it dispatches the context's next job, and it does so from the cycle in which it ends the job, so the engine withdraws a go it offers in that cycle just as irb_host drops it.
The engine makes no further read request and gives no go, drops every beat still due on the request it has made, lets its accumulator and core writes drain and reports its result with no error of its own and no write-back.
irb_host frees the HARQ lock at that result.
A stored-record read that has been requested is still taken in full, together with the column sweep of step 3, because neither can be withdrawn, but the sample read is then not requested.
For example, a job of C64[142,71] with E = 142 that passes its deadline 20 beats into its 54-beat sample read takes the other 34 beats as they come, drops them and then reports its result.
The engine ignores the flag for a memory job once its go has been taken, and such a job writes its record back as usual.

Sample rate
  A 128-bit read beat carries two GF(256) symbols or two and two thirds GF(64) symbols, and a stream beat one or one and a third.
  The engine therefore takes up to three symbols per cycle, so neither source waits for it and the samples are in the core a few cycles after the last beat.
  irb_harq_src keeps the sample bytes in a 40-byte buffer, which takes a whole beat whenever 24 bytes or fewer are held and gives out as many whole symbols as it holds, up to three.
  irb_harq_walk gives the columns of the next three transmitted symbols, and the walk, the source and the accumulator all step by the number of symbols taken.
  A QAM symbol is D bytes, so a beat carries more symbols than the engine takes in a cycle (a 128-bit beat holds eight 64-QAM symbols of GF(64)).
  On the stream the source then holds TREADY low while its buffer is full, and the backlog at the last beat is a few symbols.
  From memory the engine paces its sample read requests by the room in its own buffer, so that the beats of the last burst do not arrive much faster than the engine takes them, and its first row still comes within 64 cycles of the last sample read beat.
  Sample pacing below gives the rule and the backlog it leaves at the last beat.

Sample pacing
  A BPSK job reads its samples with one request, because the engine takes a 128-bit beat faster than irb_dma delivers it.
  A QAM job reads them in requests of at most 32 bytes (``PACE_CHUNK`` of irb_harq_rd), each ending on a 32-byte boundary of memory so that no beat is read twice.
  The engine makes the next request only when the bytes it has requested and not yet received, the bytes held in its source buffer and the new request together stay within 32 D bytes (``PACE_AHEAD`` per sample of a symbol).
  The engine takes 3 D bytes a cycle, so at any time at most about 11 cycles of samples are ahead of it, whatever the modulation, and at most four 32-byte requests are open.
  Read in one request, a 142-symbol 64-QAM job would still have about 30 cycles of samples to take at its last beat (18 beats in as many cycles, against 48 cycles at 6 bytes a cycle).
  On the stream the source buffer holds TREADY low while it is full, so the backlog there is at most its 40 bytes.
  A job that reaches its deadline makes no further request, and one whose read fails stops requesting after the failed request.

  ===============  ===  ===============  =====================  ======================================
  Modulation       D    Bytes per cycle  Ahead of the engine,   Go after the last beat at the engine's
                                         at most                port (memory, stream)
  ===============  ===  ===============  =====================  ======================================
  16-QAM, GF(64)   3    9                96 bytes, 11 cycles    7, 6 cycles (C64[142,71])
  64-QAM, GF(64)   2    6                64 bytes, 11 cycles    8, 10 cycles (C64[142,71])
  16-QAM, GF(256)  4    12               128 bytes, 11 cycles   7, 7 cycles (C256[106,53])
  ===============  ===  ===============  =====================  ======================================

  The last column is measured by ``dv/tests/unit/test_harq_qam.py::qam_intake_latency`` (``make unit-small`` and ``make unit-large``, the same on both builds within a cycle) with every beat offered back to back, read data 8 cycles after its request and the core always ready.
  The test requires 18 cycles or fewer, as ``test_harq.py::full_rate_intake`` does for BPSK, so the go-to-first-row time of the core keeps the urgent start within 64 cycles of the last beat.
  Pacing makes the intake of a QAM job from memory slower than the engine's rate (the 64-QAM job above takes its 19 beats over 70 cycles, where the engine alone needs 48), but not its end, from which the urgent start counts.
  The top-level latency from the last beat at the memory port was not measured here.

Accumulator banks
  The running records are held in four banks by the column's two low bits, each an ``irb_ram_1r1w`` of N_MAX / 4 records.
  With the record and its place (93 bits in the large build, 72 in the small) each bank maps to two register-file macros, 128x64 in the large build and 64x64 in the small.
  Three symbols are added in one cycle only if their columns are in three different banks.
  Consecutive positions of the circular buffer are consecutive columns, except where the buffer skips the shortened columns or wraps, so a cycle takes fewer symbols only there.
  For example, with K = 71 and S = 11 the positions 59, 60 and 61 are the columns 59, 71 and 72, and columns 59 and 71 share bank 3, so that cycle takes one symbol.
  A repeated column always meets itself in its bank, so a circular buffer shorter than three symbols is walked at one or two symbols per cycle.
  Each record also holds its column's bank and address in the core's sample buffer, written with the starting record in step 3, so the updated columns carry their place without another lookup.

Read-modify-write
  The accumulator reads a bank in the cycle of the operation, and the record comes back two cycles later.
  The sum is formed and written back in that cycle and goes on to the core writes or the write-back, so an operation's result leaves two cycles after it was issued, as it did when the banks were flip-flops.
  A column that comes up again one or two operations later is read before its previous write has landed, because the RAM returns the old word for a write in the cycle of the read and cannot see one made in the cycle after.
  Each bank therefore keeps its last two writes (address and record), and an operation takes the newer matching one instead of the RAM's word.
  Three operations or more apart the RAM already holds the write.
  For example, a circular buffer of two positions (S = K - 1 and PN = M - 1) adds its two columns in every operation, and each operation takes both records from the write one operation ahead.
  ``dv/tests/unit/test_harq.py::column_repeats`` walks buffers of 2 to 12 positions from memory and from the stream, at full rate and with stalls, in both fields and with combining, and the cover properties ``c_repeat_next_*`` and ``c_repeat_second_*`` of irb_harq_acc mark the two forwarding distances.

Core writes
  The core's sample buffer is banked like the posterior store, and consecutive columns can share a bank (in the C64[142,71] table of the small build, 46 of 140 column triples do).
  A write to the core has three lanes, and the lanes of one write always name different banks.
  irb_harq_load puts every updated column into a four-entry queue for its bank, and each cycle the heads of up to three non-empty banks leave together, chosen round robin from the bank after the last one served.
  The choice of banks is made a cycle ahead, for the cases with and without a write taken, and held in flip-flops, so a write leaves the unit from the queue heads through their multiplexers.
  Each bank queue is a ring with its own read and write pointers, so the core's ready moves only the read pointers and counts and never the queue entries.
  Both are timing measures and move no cycle at the port.
  All writes of a column pass through one queue, so the core still sees them in order.
  The hard decision of a QAM column is formed as the word leaves the word queue for the bank queues, so the products ``k A_b`` and the threshold compares stay off the accumulator's path into the word queue.
  In irb_smp_store each lane goes straight to its bank's write buffer (``WBUF_DEPTH`` = 4), which drains on cycles without a preparation read and forwards to reads of the same address, so a sample still in the buffer at the go is read correctly.
  The store takes a write only while every bank's buffer has room for one more entry, which it counts the way the RAM wrapper fills and drains it.
  The hard decisions of the lanes go to irb_dec in the same cycle, so a write is offered only while the context's decision half for the next job is free.

A bulk output packet to memory waits for the bulk write queue, which can be busy with a bulk HARQ write-back of up to 384 beats.
irb_out therefore buffers a whole bulk packet (``ceil(N_MAX m / 128)`` beats), so the core's beat port is free for the urgent packet behind it.

Code table image
----------------

A code table image is a sequence of 32-bit little-endian words.
Fields not named are zero.

==========  =================================================================
Word        Contents
==========  =================================================================
0           magic 0x31425249 ("IRB1")
1           [0] field (0 GF(64), 1 GF(256)), [11:8] p, [23:16] dmax
2           [15:0] N, [31:16] K
3           [15:0] M, [19:16] dc_max, [23:20] largest column weight
4           [7:0] offset c, [13:8] scale s
5           [15:0] number of words in the image
6           [7:0] dmax of 16-QAM, [15:8] dmax of 64-QAM, 0 for the BPSK dmax of word 1
7           zero
8 to 8+N-1  column j: [7:0] bank, [15:8] address in the bank
then        M row records in the host's row order
==========  =================================================================

A row record is one header word (``[15:0]`` natural row index, ``[19:16]`` row weight d_c) followed by d_c edge words (``[15:0]`` column, ``[23:16]`` h, ``[31:24]`` h^-1).
The image is padded with zero words to a multiple of four words.

Channel constants
~~~~~~~~~~~~~~~~~

irb_code keeps ``dmax_k,b`` and ``recip_k,b`` of every slot, modulation and count 1 to 15 in flip-flops and gives them on two ports.
The entry of count 0 reads as zero on both.

===============  ===  ===================================================  ==================================================================
Port             Dir  Type                                                 Meaning
===============  ===  ===================================================  ==================================================================
o_slot_chan      out  ``chan_par_t [SLOTS-1:0][CHAN_PARS-1:0]``            BPSK constants per slot and count
o_slot_chan_qam  out  ``chan_par_t [SLOTS-1:0][MODS-1:1][CHAN_PARS-1:0]``  16-QAM (index 1) and 64-QAM (index 2) constants per slot and count
===============  ===  ===================================================  ==================================================================

The loader takes the three dmax values from words 1 and 6 (a QAM field of 0 gives BPSK's dmax) and checks the PARAMS rule on each of them.
Once the header passes, ``irb_recip_div`` divides one dmax at a time, 15 counts of 20 cycles each (a load step and 19 quotient bits).
Each result is written to every modulation with that dmax, so we divide once for a table whose QAM fields are 0 or equal to BPSK's, twice for two distinct values and three times for three.
The divider therefore runs for 301, 601 or 901 cycles from the header check.
It runs beside the body parse and the loader's done waits for it, so a load of a table with distinct QAM dmax values can end up to 600 cycles later than one without, and only when its body takes fewer cycles than the divider.
``dv/tests/unit/test_recip_div.py`` checks every written constant against the formula and the run lengths, for shared and distinct dmax values and the PARAMS extremes.

The QAM constants (15 counts of 44 bits for each slot and QAM modulation) add 5,280 flip-flops to irb_code in both builds, which is small beside its row and column RAMs.
We keep them as flip-flops rather than a RAM, because irb_prep reads any slot's constants for every lane in every cycle.

First-iteration span
~~~~~~~~~~~~~~~~~~~~

While a table loads, irb_code runs the issue rule over its rows in host order with empty pipelines and the first row at cycle 0, and gives the result per slot on ``o_slot_span`` (16 bits, in cycles).
The span is ``W_1 - I_1`` of that plan, the last row's issue cycle plus L_row.
Row i issues at the latest of three cycles: one after row i - 1, T_row after row i - P, which is the previous row on its pipeline whatever the offset, and L_row after the latest earlier row that shares a column with it.
With empty pipelines the offset changes no row's cycle, so the span is also the largest over the offsets 0 to P - 1.
For example, C64[142,71] gives 734 cycles on the small build and 424 on the large build, against 7,384 cycles for the bound ``M L_row``.

``irb_code_span`` follows the loader's edge words.
A RAM of N_MAX entries holds the last row that touched each column, written as each edge passes, and the row's dependence is the latest of those rows over its edges, because issue cycles grow with the position.
A second RAM of M_MAX entries holds each row's issue cycle, read once per row for its dependence.
A row takes at least four words, so the cycle of one row is always written before the next row reads it.
The loader reports its done only after the last row's span is in, and the slot's span is written at the same clock edge as its valid bit, so ``o_slot_span`` is valid whenever ``o_slot_valid`` is set and holds until the slot's next successful load.
``dv/tests/unit/test_code.py`` compares it with ``irbmodel.planner.plan_rows`` for every code in ``dv/codes`` that the build takes and for C64[142,71] in eight random row orders.

Decoding accuracy
-----------------

We hold the decoder to a floating-point reference.
The requirement is that the bit-accurate model, at 15 layered iterations with the table's parameters, comes within 0.3 dB of a floating-point QSPA at 30 flooding iterations, measured at a frame error rate (FER) of 1e-2 with at least 50 frame errors per point.
Both decoders see BPSK over AWGN with the signed 8-bit samples of the channel list section, and Eb/N0 counts the K information symbols over the N sent ones.

Measurement
~~~~~~~~~~~

``make accuracy`` runs ``dv/accuracy/run.py``, which decodes random codewords of ``c64_142_small`` and ``c256_106_large`` on a grid of Eb/N0 points 0.2 dB apart.
Frames come in chunks of 200, and chunk i of a point is drawn from a seed made of the code, the Eb/N0 and i, so every decoder sees the same frames at a given point.
A point runs its chunks in order until 50 frame errors are reached, so its counts do not depend on the number of processes.
Starting from a fixed Eb/N0 per code and decoder, the runner steps up or down until two points bracket FER 1e-2, and the crossing is interpolated linearly in log FER between them.
A frame counts as an error when any of its N decided symbols differs from the codeword.
The target fails, and so does the make target, when a point lacks its 50 errors, a decoder has no crossing or a gap exceeds 0.3 dB.

The model is far too slow in Python for this, so the runner uses a compiled kernel (``dv/accuracy/irb_kernel.cpp``, built with ``g++ -O2``) that repeats the model's integer arithmetic step by step.
``dv/model/tests/test_kernel.py`` compares the two on random frames from Eb/N0 1.0 dB to 2.5 dB, some failing and some converging, on HARQ-combined frames with punctured and shortened symbols, and after one, two and three iterations.
Decisions, hard decisions, iterations, status, syndrome weight and every posterior and edge message must be equal.
The kernel also carries the switches of the experiments below, which leave the product arithmetic untouched when they are off.

The reference, ``irbmodel.qspa``, is an exact flooding QSPA over the whole field.
The check node is computed with the Walsh-Hadamard transform in the probability domain and the variable node in the log domain, and no list is truncated anywhere.
Check-node probabilities are floored at 1e-30 after the inverse transform, only to remove rounding below zero.
Its tests compare the check node with a brute-force sum over all symbol pairs, the channel values with the Gaussian log-likelihood, and the posteriors on a small tree-shaped code with the exact symbol marginals over all 262,144 codewords.

Results
~~~~~~~

The complete run (``make accuracy ACCURACY_ARGS="--processes 4"``) took 1,991 s on four processes of a shared machine.
It misses the 0.3 dB target on both codes.

==============  ========================  ==========================  ========  ========
Code            QSPA, 30 iterations       Model, 15 iterations        Gap       Target
==============  ========================  ==========================  ========  ========
C64[142,71]     1.70 dB                   2.22 dB                     0.52 dB   missed
C256[106,53]    1.56 dB                   2.38 dB                     0.83 dB   missed
==============  ========================  ==========================  ========  ========

==============  ========  ======  ======  ======  ========  ===============
Code            Decoder   Eb/N0   Frames  Errors  FER       Mean iterations
==============  ========  ======  ======  ======  ========  ===============
C64[142,71]     QSPA      1.6     3,200   52      1.63e-2   7.84
C64[142,71]     QSPA      1.8     8,200   51      6.22e-3   6.61
C64[142,71]     model     2.2     4,600   51      1.11e-2   4.66
C64[142,71]     model     2.4     11,800  50      4.24e-3   4.18
C256[106,53]    QSPA      1.4     2,200   53      2.41e-2   8.42
C256[106,53]    QSPA      1.6     6,600   51      7.73e-3   6.82
C256[106,53]    model     2.2     2,600   55      2.12e-2   4.96
C256[106,53]    model     2.4     5,600   52      9.29e-3   4.34
==============  ========  ======  ======  ======  ========  ===============

Before the out-of-list offsets were adopted, the model's check node gave a full output list its smallest value as the floor and a short one the bound, and a channel list took the value of its floor pattern.
With that rule the complete run (``make accuracy ACCURACY_ARGS="--processes 2"``, 2,273 s) crossed at 2.51 dB and 2.88 dB, gaps of 0.81 dB and 1.32 dB to the same QSPA points.
The harness keeps that rule as the decoder ``full_last``.

Where the loss comes from
~~~~~~~~~~~~~~~~~~~~~~~~~

To find the loss we start from a floating-point layered EMS and switch on the product's arithmetic one piece at a time, on the same frames.
In the floating-point steps values are kept in units of 2^-16 of the integer possibility, with a top value of 2^50, so nothing saturates, and the channel values are Algorithm 1's distances without clipping, rounded only to that unit.
Each row of the table below adds one change to the row above it.

==============  =======================================================================================
Step            Change
==============  =======================================================================================
float_full      full lists of q entries, exact max-sum check node, no mu rule, no scaling
list_caps       lists capped at n_m, the exact check node's out-of-list value is its (n_m + 1)-th value
mu_rule         the mu rule with the table's offset c
bubble_cn       the four-bubble check node with its streaming, still with the exact out-of-list value
out_of_list     the former floor rule (smallest value of a full output, bound of a short one)
integer_chan    Algorithm 1 with the table's p and dmax
widths          VAL bits and VMAX of the specification
scaling         output scaling by s/32 with the table's s, which is ``full_last``
floor_offsets   CN_FLOOR_OFFSET and CHAN_FLOOR_OFFSET, which is the model
==============  =======================================================================================

This comparison gives a FER per step at one Eb/N0 rather than a crossing, so it is not held to the 50-error rule.
It was run with ``make accuracy ACCURACY_ARGS="--fixed-db 2.2 --frames N --codes CODE --decoders STEPS"`` on 1,000 frames of C64[142,71] and 400 frames of C256[106,53], both at 2.2 dB.
At 2.2 dB the QSPA is already below FER 1e-2 on both codes, as the points above show.
The rows up to scaling were measured before the offsets were adopted, and the last two rows were run again on the current harness and gave the same counts.

==============  ====================  =====================
Step            C64[142,71] errors    C256[106,53] errors
==============  ====================  =====================
float_full      0                     0
list_caps       13                    52
mu_rule         13                    52
bubble_cn       20                    42
out_of_list     31                    60
integer_chan    30                    60
widths          30                    60
scaling         48                    92
floor_offsets   11                    7
==============  ====================  =====================

On C64[142,71] the float_full decoder itself crosses FER 1e-2 at 1.85 dB (1.8 dB: 51 errors in 3,800 frames, 2.0 dB: 50 in 12,400), which is 0.15 dB behind the QSPA (``make accuracy ACCURACY_ARGS="--codes c64_142_small --decoders float_full --start-db 1.8"``, 856 s on two processes).
The layered schedule and the max-sum check node therefore account for only a small part of the gap.
Capping the lists costs the most, and much of that comes from the values given to the symbols outside a list rather than from the cap itself.
The (n_m + 1)-th value is too optimistic for the many symbols below it, and the former floor rule is no better.
The four-bubble check node costs little, and the mu rule with these offsets changes neither the error count nor the mean iterations on these frames.
Integer channel values and message widths cost nothing we can see, while scaling by 29/32 costs a lot with the former out-of-list values.

Out-of-list offsets
~~~~~~~~~~~~~~~~~~~

The specification places the out-of-list values a fixed step below the last listed value (see the ECN output floor and the channel list floor).
CN_FLOOR_OFFSET is 8 for GF(64) and 16 for GF(256), and CHAN_FLOOR_OFFSET is 16 and 32, which is 2^(p-5) and 2^(p-4) at the tables' p.
They are constants per field, so the RTL needs neither the table's p nor a shifter for them.
The change keeps n_m, the mu rule, Algorithm 1, the bubbles, the widths, the scaling and the timing of every unit, and it gains 0.29 dB on C64[142,71] and 0.49 dB on C256[106,53] over ``full_last``.

We tried the other free parameters on the frames of the step table.
Each variant is a change to ``full_last`` unless its name begins with floor_offsets, in which case it is a change to the model.

=======================================  ====================  =====================
Variant                                  C64[142,71] errors    C256[106,53] errors
=======================================  ====================  =====================
full_last (the former rule)              48                    92
floor_offsets (the model)                11                    7
cn_floor_minus (ECN offset alone)        20                    60
cn_full_floor_minus (full lists only)    29                    65
chan_floor_minus (channel offset only)   37                    93
cn_floor_exact                           26                    70
bubbles_3x3 (three rows, three columns)  48                    98
steps_plus_8 (eight more pops)           37                    92
vmax_x2 (one more value bit)             48                    92
post_floor_dropped                       981                   397
floor_offsets_scale_30                   7                     6
floor_offsets_post_floor_minus_16        428                   240
floor_offsets_post_floor_kept_64         11                    7
=======================================  ====================  =====================

The ECN offset alone helps, the channel offset alone does not, and the two together do far more than either.
More bubbles and wider values change nothing, and eight more pops help a little on C64[142,71] only, which agrees with the small cost of the bubble check node in the step table.
The posterior floor must stay the sum of the two floors.
Raising it to the first dropped value makes almost every frame fail, and lowering it by even 16 makes the decoder diverge, probably because the extrinsic floor takes the offset again at every iteration.
Scaling by 30/32 looks slightly better than 29/32 on these frames, and the sweep below measures it.

Sweep of the offsets and the scale
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We swept both offsets from a quarter to four times their values with the tables' scale of 29/32, at 2.2 dB on 2,000 frames of C64[142,71] and 800 frames of C256[106,53].
The first 1,000 and 400 of them are the frames of the step table.
A swept decoder is named after its base and the fields it changes, so the point at CN_FLOOR_OFFSET 4 and CHAN_FLOOR_OFFSET 8 was run with ``make accuracy ACCURACY_ARGS="--fixed-db 2.2 --frames 2000 --codes c64_142_small --decoders model:cn=4,chan=8"``.
The tables give the frame errors, with one row per CN_FLOOR_OFFSET and one column per CHAN_FLOOR_OFFSET.

==================  =====  =====  =====  =====  =====
C64[142,71]         4      8      16     32     64
==================  =====  =====  =====  =====  =====
2                   50     40     38     132    838
4                   41     31     30     105    739
8                   32     29     23     52     554
16                  66     43     24     23     288
32                  613    474    270    146    444
==================  =====  =====  =====  =====  =====

==================  =====  =====  =====  =====  =====
C256[106,53]        8      16     32     64     128
==================  =====  =====  =====  =====  =====
4                   57     54     99     442    688
8                   39     26     47     308    684
16                  52     20     18     136    613
32                  288    129    42     40     420
64                  600    646    637    476    662
==================  =====  =====  =====  =====  =====

The specification's pairs (8 and 16, 16 and 32) give the fewest errors on both codes.
The valley is broad and runs along a channel offset of about twice the check-node offset.
Far from it, at a channel offset of 64 or a check-node offset of 32 for GF(64) (128 and 64 for GF(256)), many frames fail.
Halving or doubling the pair costs between 0 and 22 errors, so there is nothing to gain from the offsets alone.

The scale was then swept over 26/32 to 31/32 with the specification's offsets on the same frames, with 1,600 frames of C256[106,53].
We also ran 32/32 (no scaling), which is outside the requirements' scaling near 0.9.

=====  ====================  =====================
s      C64[142,71] errors    C256[106,53] errors
=====  ====================  =====================
26     67                    91
27     39                    60
28     27                    41
29     23                    32
30     14                    32
31     13                    28
32     13                    25
=====  ====================  =====================

Less scaling is better up to no scaling at all, with the offsets in place.
At 30/32 and 31/32 we also moved one or both offsets by half their value, and no such point was clearly better than the specification's offsets (the best, ``model:cn=16,chan=24,scale=30``, made 25 errors against 32 on C256[106,53], and its crossing below shows no gain).
The best points were then measured to 50 frame errors per point, like the model, and the table compares their crossings with the model's.
Each was run as ``make accuracy ACCURACY_ARGS="--processes 1 --codes CODE --decoders NAME --start-db 2.2"``, and the QSPA crossings are those of the complete run.

=================================  ===========  ========  ============  ========
Decoder                            C64[142,71]  Gap       C256[106,53]  Gap
=================================  ===========  ========  ============  ========
model (29/32)                      2.22 dB      0.52 dB   2.38 dB       0.83 dB
model:scale=30                     2.18 dB      0.48 dB   2.37 dB       0.81 dB
model:scale=31                     2.16 dB      0.46 dB   2.34 dB       0.79 dB
model:cn=16,chan=24,scale=30       not run                2.37 dB       0.81 dB
=================================  ===========  ========  ============  ========

The points behind these crossings are 9.29e-3 at 2.2 dB and 2.00e-2 at 2.0 dB for C64[142,71] at 30/32, 8.62e-3 and 1.93e-2 at 31/32, and 1.96e-2 at 2.2 dB and 8.67e-3 at 2.4 dB for C256[106,53] at 30/32, 1.73e-2 and 7.97e-3 at 31/32.
Scaling by 30/32 gains 0.04 dB and 0.02 dB and 31/32 gains 0.06 dB and 0.04 dB.
A FER from 50 errors has a relative spread of about 14 %, which moves a crossing by about 0.03 dB at these slopes.
The model's own points were run again with the current harness and gave the same counts as the complete run.
The tables keep 29/32, because neither gain brings a code near the target and 31/32 is no longer a scaling near 0.9.

Cost of the list caps
~~~~~~~~~~~~~~~~~~~~~

To measure what the caps themselves cost, we decode with a floating-point layered EMS whose lists are capped at n_m and whose check node is the exact max-sum one, truncated to its n_m best symbols.
It has no mu rule and no scaling, and it uses the specification's out-of-list rule, with the out-of-list value of a check-node output CN_FLOOR_OFFSET below its last listed value (never below the smallest value of any symbol) and the channel floor CHAN_FLOOR_OFFSET below the floor pattern's value.
The harness calls it ``float_caps``, and ``float_caps:cn=8,chan=16`` is this rule for GF(64).
On the step table's frames it made 11 errors in 2,000 frames of C64[142,71] against 13 with CN_FLOOR_OFFSET 4 and CHAN_FLOOR_OFFSET 8, 25 with 16 and 32, and 14 when scaled by 30/32, so the specification's offsets are also its best.
Without the offsets, with the exact (n_m + 1)-th value as the out-of-list value, it made 113 errors in 800 frames of C256[106,53].

==============  =============================  ===========  ====================  =================
Code            Decoder                        Crossing     Gap to the QSPA       Gap to float_full
==============  =============================  ===========  ====================  =================
C64[142,71]     float_full (full lists)        1.85 dB      0.15 dB               0
C64[142,71]     float_caps:cn=8,chan=16        2.11 dB      0.41 dB               0.26 dB
C256[106,53]    float_full (full lists)        1.78 dB      0.23 dB               0
C256[106,53]    float_caps:cn=16,chan=32       2.29 dB      0.74 dB               0.51 dB
==============  =============================  ===========  ====================  =================

The float_caps crossing of C64[142,71] lies between 1.69e-2 at 2.0 dB (54 errors in 3,200 frames) and 6.76e-3 at 2.2 dB (50 in 7,400), run with ``make accuracy ACCURACY_ARGS="--processes 1 --codes c64_142_small --decoders float_caps:cn=8,chan=16 --start-db 2.0"`` (411 s on one process).
Its C256[106,53] crossing lies between 1.39e-2 at 2.2 dB (53 errors in 3,800 frames) and 6.79e-3 at 2.4 dB (53 in 7,800), run in the same way with ``--start-db 2.2`` (938 s on one process).
The float_full crossing of C256[106,53] lies between 3.64e-2 at 1.6 dB (51 errors in 1,400 frames) and 8.67e-3 at 1.8 dB (52 in 6,000), run with ``make accuracy ACCURACY_ARGS="--processes 3 --codes c256_106_large --decoders float_full --start-db 1.8"`` (1,825 s on three processes).

So lists capped at 16 and 24 cost 0.26 dB and 0.51 dB against full lists, and the capped decoder is already more than 0.3 dB behind the QSPA on both codes before any of the product's arithmetic.
With the requirements' caps the target cannot be met by tuning the out-of-list offsets, as the sweeps above also show for the model.
The bubble check node, the mu rule, the integer channel values, the widths and the scaling together add only 0.11 dB on C64[142,71] and 0.09 dB on C256[106,53] to the capped decoder.

QAM
~~~

``make accuracy-qam`` compares the model at 15 layered iterations with a floating-point QSPA at 30 flooding iterations whose channel values are the exact symbol likelihoods (a Gaussian per level in every dimension, multiplied over the dimensions), for C64[142,71] on 64-QAM and C256[106,53] on 16-QAM.
The requirements set no target for it.
Eb/N0 counts the information symbols that are sent, and the noise of a dimension is scaled by the mean energy of its levels, which gives exactly the BPSK frames of the runs above for BPSK.
The channel lists come from the Python model and the rest of the decoder from the compiled kernel, which ``dv/model/tests/test_kernel.py`` holds to the model on QAM frames.
The last run (``make accuracy-qam ACCURACY_ARGS="--processes 2"``) took 830 s on two processes, with at least 50 frame errors at every point.

==============  ==========  =====  ======================  ======================  =======
Code            Modulation  dmax   QSPA at FER 1e-2        Model at FER 1e-2       Gap
==============  ==========  =====  ======================  ======================  =======
C64[142,71]     64-QAM      16     6.16 dB                 6.60 dB                 0.44 dB
C256[106,53]    16-QAM      64     3.79 dB                 4.53 dB                 0.74 dB
==============  ==========  =====  ======================  ======================  =======

The points behind the crossings (errors in frames) are 54 in 2,400 at 6.0 dB and 50 in 6,200 at 6.2 dB for the QSPA and 57 in 1,400 at 6.4 dB and 50 in 5,200 at 6.6 dB for the model on C64[142,71], and 57 in 1,200 at 3.6 dB, 51 in 5,400 at 3.8 dB, 52 in 3,000 at 4.4 dB and 52 in 7,000 at 4.6 dB on C256[106,53].

The loader takes a dmax down to ``(2^p - 1) / 32``, so with the tables' p of 8 and 9 the 64-QAM dmax can go down to 8 and the 16-QAM one down to 16.
We screened both ranges with the harness's fixed-point mode on the model alone, for example ``make accuracy-qam ACCURACY_ARGS="--processes 2 --codes c64_142_small --decoders model --fixed-db 6.6 --frames 6000 --qam-dmax c64_142_small=16"``.
A longer screen of a code reuses the frames of the shorter one at the same Eb/N0 and adds more.
Each screen point took 10 to 90 s on two processes.

==========================  ===========================================================================
Screen                      Frame errors at dmax
==========================  ===========================================================================
64-QAM, 6.6 dB, 1,000       24 (8), 14 (10), 10 (12), 7 (14), 7 (16), 10 (20), 12 (24), 72 (32)
64-QAM, 6.6 dB, 6,000       95 (12), 65 (14), 65 (15), 64 (16), 68 (17), 69 (18), 66 (20)
16-QAM, 4.4 dB, 1,000       113 (16), 82 (20), 62 (24), 32 (32), 21 (40), 18 (48), 18 (64)
16-QAM, 4.4 dB, 4,000       101 (40), 79 (48), 70 (56), 60 (60), 68 (63), 71 (64), 70 (72), 112 (90)
16-QAM, 4.6 dB, 8,000       60 (56), 68 (60), 61 (64)
==========================  ===========================================================================

64-QAM has a broad valley from 14 to 20, and we take 16, which made the fewest errors.
Its reciprocal at count 1 is 261,120, which needs 18 bits, so this dmax became possible only with the 19-bit reciprocal.
It gains 0.39 dB over the former dmax of 32 (6.60 dB against 6.99 dB in the run before the change).
16-QAM gains nothing below 64: 16 to 48 make more errors, and 56 to 63 are within the spread of 64 (a count of about 65 errors spreads by about 12 %), with 60 ahead of 64 at 4.4 dB and behind it at 4.6 dB, so it keeps 64, which the former rule already took.
The harness uses these values unless ``--qam-dmax`` is given.
The code tables in ``dv/codes`` keep word 6 at zero, because the host writes a modulation's dmax into the image it loads.

Synthesis and timing
--------------------

We synthesize with the OpenROAD flow scripts for ASAP7 (``$FLOW_HOME``) and the slang front end, on one clock at 450 MHz (2,222 ps), and time every run before placement at the slow (WC) and the fast (BC) corner.
``make synth`` runs every line of ``syn/synth_runs.txt`` as a make job of its own (``make synth-large-irb_out`` runs one), ``SYNTH_JOBS`` at a time, each through ``syn/synth.sh`` and the flow on two cores, and a level starts after the runs of its black boxes.
``SYNTH_JOBS`` defaults to one job per two cores and per 5 GB of free memory, so an eight-core machine with 24 GB runs four at a time.
``BUILDS`` and ``SYNTH_TOPS`` limit it to the builds and tops named (for example ``make synth BUILDS=large SYNTH_TOPS=irb_out``).
A failed run does not stop the others, and the target fails at the end and names every failed run.
There are no wires and no clock tree at this point, so the slack bounds the logic depth of a stage and nothing more.
No timing exception is set, so the reset input is timed like every other input, and in a level run each unit model's reset gets a buffer of its own (see below).

The design is synthesized unit by unit at full size, not as a whole.
The large build's decoder has four check nodes and 32 lanes of channel generator and VNU, about three million generic gates by ``syn/area.sh``, and a hierarchical run of the small top, a third of that size, had not finished synthesis after 85 minutes on an eight-core machine.
So every unit of either build has a run of its own, and each level above the units (irb_pipe, irb_core and irb_top) has a run after its units, in which they are black boxes.
A line of ``syn/synth_runs.txt`` gives the build, the top, what the run is signed off on (``synth`` or ``layout``, see Slack floor) and its flow, and then the level's black boxes and any top parameters (``INIT_LANES=3``).

=====  ===============================================  ====================================================
Flow   Synthesis                                        Timing
=====  ===============================================  ====================================================
hier   every module kept as its own hierarchy           by the flow at the floorplan (``syn/paths.tcl``)
plan   flattened                                        by the flow at the floorplan (``syn/paths.tcl``)
flat   flattened, the listed modules as black boxes     OpenSTA on the netlist (``syn/sta_netlist.tcl``)
=====  ===============================================  ====================================================

A level is flattened because the flow's hierarchy pass needs a size for every module, and it is timed on its netlist because the floorplan cannot place a cell that has no layout view.
irb_sched and the small build's units are flattened too, because that is much faster (irb_sched takes over two and a half hours hierarchically, against 20 minutes flattened).
On a machine shared with several layouts, the Yosys step of the small units took from 37 s (irb_vnu_back) to 16 minutes (irb_dec) in ``make synth BUILDS=small``.
On one netlist the two timings agree: irb_out's hierarchical netlist gives +500.9 ps of setup and +26.1 ps of hold slack both at the floorplan and in OpenSTA.
Note that the two flows do not time the same netlist.
A hierarchical run is timed at the floorplan, after the flow's own setup repair there (gate sizing, pin and threshold-voltage swaps and buffer removal, ``$FLOW_HOME/scripts/floorplan.tcl``) and after its hold repair (``repair_timing -hold`` in ``syn/paths.tcl``), while a flat run, and so every level, is timed on the netlist as Yosys and ABC left it, with no repair.

The hold repair is there for one kind of path.
Every flip-flop of the ASAP7 netlist is a DFFHQx4, whose clock-to-output time at BC is 48 ps, and a register-file macro's address and write-data pins have a Liberty hold time of 50 ps, so a flip-flop that drives such a pin with no logic between fails hold by 2 ps with ideal clocks.
Every layout mends such a path after the clock tree, and the floorplan runs now mend it the same way, with buffers that stay in the timed netlist and its models.
The repair inserts no buffer where hold is met, so it changes no other run.
The small build's irb_code has such a path (its span unit's issue RAM takes its write address from ``s3_pos_r``) and runs flattened but timed at the floorplan (``plan``), where the repair inserts 8 buffers and leaves +7.5 ps of hold slack at BC.
The small build's irb_dma has such a path too (``r2_data_r`` to its receive buffer's write data), and it is the same netlist as the large build's irb_dma, because irb_dma reads no build parameter, so it is signed off on the large build's layout (see Layout).

For every run the script prints the cell count (and the area for a hierarchical run), the worst setup endpoints, and every combinational path from an input port to an output port with the worst slack of each pair of ports (``syn/port_paths.tcl``).
It fails when the flow, a report or a section of one is missing or does not parse, and ``syn/check_flow.py`` fails the run on setup slack below its floor, on a run that gives no setup or no hold figure, and, for a run signed off on synthesis, on negative hold slack at either corner.
A run signed off on layout only prints its hold slack here, because its hold is signed off by ``make pnr`` after the clock tree and the flow's hold repair (irb_dma has -2.3 ps before placement and +1.9 ps at BC after layout).

Every run that a level lists as a black box also writes a Liberty timing model of its netlist at each corner (OpenSTA's ``write_timing_model``, ``model_WC.lib`` and ``model_BC.lib`` in the run's folder under ``build/flow``).
A model gives each input its setup and hold constraint against the clock, each output its delay from the clock, and each combinational path between two ports its delay, all as the unit's own netlist times them.
A level run reads the models of its black boxes in place of the units, so every path from a register in one unit to a register in another is timed whole, through the port logic of both units and the level's own logic between them, such as irb_code_arb or the core's stores, for setup and hold at both corners.
The level's own model is then read in the level above, irb_pipe's in irb_core and irb_core's in irb_top.

A model is right only for the parameters its unit was synthesized at.
``syn/box_params.py`` elaborates the unit of every black box with slang at its run's parameters and fails the level where an instance has another value for any parameter or localparam.
irb_core sets irb_dec's INIT_LANES to 3 against its default of 1, so irb_dec runs with ``INIT_LANES=3`` in both builds.
The flow does not notice a change of top parameters, so ``syn/synth.sh`` records them in the run's folder (``top_params``) and refuses a folder made with others.
A level also fails when a model is missing, when its run had other top parameters, or when it is older than the constraint, ``syn/config.mk``, the build's file list, any file that its own unit's elaboration reads or the models of its own black boxes. ``syn/unit_sources.py`` lists those files from a slang elaboration of the unit at its run's parameters (the modules of its hierarchy, and every package and include file of the build), so after an RTL change only the units that read the changed file, and the levels above them, must run again. A run records its parameters but not its flow, so a unit moved to the other flow must be run again by hand.

The netlist timing reads the Liberty files that the flow reads at each corner, which are the standard cells and the fakeram and fakeregfile macros of ``syn/config.mk``.
It names every instance that neither a Liberty file nor a model describes, and the check fails a run with such a black box, because the timer drops every path through it.
The RAM wrappers of irb_pipe (``irb_ram_sp``, the edge-message RAMs and extrinsic rings of every lane, with their write buffers, forwarding compares and read multiplexers) are synthesized inside its level run at the core's parameters, and the posterior banks of ``irb_post_store`` and the sample store inside irb_core's, so their macros' address, write-data and read-data paths are timed there.

In a level run the constraint's driving cell would drive the reset pins of all unit models at once, a net that no layout leaves unbuffered, so ``syn/sta_netlist.tcl`` gives each model's reset a buffer of its own, the driving cell that the unit's own run assumes at its reset.

Results
~~~~~~~

The table gives one plain ``make synth`` (with ``SYNTH_JOBS=2``) on a clean clone of the current RTL and constraint, which passed every run of both builds in 15,392 s (4.3 hours) on an eight-core machine shared with layouts and CI.
Its longest run was the large irb_dec (7,310 s), ahead of the large irb_core and irb_top, and no flow step of any run took more than 2.7 GB (the large irb_cnu's floorplan).
Every unit's setup slack is the one the runs gave before the configuration knobs of the reduced build, whose netlists are the same (see Layout).
The figure is the WC setup slack, and the note gives what each run is signed off on.

==================  ===============  ===============  ==================================================
Run                 Large build      Small build      Note
==================  ===============  ===============  ==================================================
irb_cnu             +818.7 ps        +782.6 ps
irb_chan            +633.9 ps        +823.1 ps
irb_vnu_front       +619.8 ps        +1,171.9 ps      large signed off on layout
irb_vnu_back        +1,186.9 ps      +1,323.1 ps      large signed off on layout
irb_ecn             +788.7 ps                         signed off on layout
irb_prep            +1,160.6 ps                       signed off on layout
irb_sched           +528.3 ps        +615.0 ps        flattened
irb_dec             +852.4 ps        +825.7 ps
irb_dma             +515.7 ps        +527.8 ps        both signed off on the large layout
irb_enc             +622.9 ps        +641.5 ps        small signed off on layout
irb_code            +579.2 ps        +637.6 ps        small timed at the floorplan
irb_out             +668.9 ps        +606.0 ps        large signed off on layout
irb_host            +553.2 ps        +634.3 ps
irb_harq            +511.8 ps        +567.4 ps
irb_pipe            +859.5 ps        +1,005.3 ps      level
irb_core            +537.5 ps        +549.9 ps        level
irb_top             +551.3 ps        +585.1 ps        level
==================  ===============  ===============  ==================================================

The hold repair of the floorplan runs inserts 8 buffers in the small irb_code, which now has +7.5 ps of hold slack at BC, inserts 128 in the large irb_dma, which goes from -2.3 to +1.4 ps, and finds no hold violation in any other floorplan run.
The small irb_dma, timed on its netlist, still prints -2.3 ps at BC, which its layout sign-off does not count, because the layout of the same netlist repairs it (+1.9 ps at BC).

Before its lanes read on registers of their own, the large irb_pipe level had +305.9 ps, on one BUFx2 that drove the write enables of all 56 edge-RAM macros and every lane's address multiplexer, because every lane's read took the same tap of the issue delay line and synthesis merged the lanes' enables (design review row 42).
Each lane now reads on a register of its own (Row timing).

The pass acknowledge of irb_code is combinational from its pass request, so the row request of a client (irb_enc or irb_core) goes through irb_code_arb and irb_code and back to the client's acknowledge in one cycle.
The irb_top level times that loop whole on the units' models.
A query of the level's netlist and models from the pass (``report_checks`` from the clients' clock pins through irb_code's pass pins, not part of the target) gives +1,244.1 ps (small) and +1,320.9 ps (large) from irb_enc's row request register to irb_core's acknowledge, and +883.0 and +931.4 ps on the same loop from the top's reset input.

The rows below are earlier runs of the units on the way to those figures, some on earlier constraints, each the flow run that ``syn/synth.sh`` makes for the unit before placement, and they are kept for the paths they name.
irb_vnu_front's worst path (``top_r``) does not pass through its running sum, and it moved from +768.7 to +619.8 ps when that sum got a reset, so the move comes from the synthesis mapping a changed netlist differently, not from a longer path.
irb_host has a row before and after its candidate was picked for both outcomes of the dispatch (see Slack floor).
irb_ecn's row is the unit at its default parameters (BANKS 2), as it is laid out, while the check nodes hold it at BANKS 3.
irb_cnu has two rows, before its level-copy change (the ring) and after it.
irb_harq has four: before its engines took three symbols a cycle, after that with its running sums in flip-flops (``wide``), with them in register-file RAMs (``RAMs``), and last with its stream ready and core write taken from registers.
irb_code has a row before and after its register-file RAMs and the first-iteration span.
irb_chan, irb_prep, irb_harq and irb_code have a row for release 1.0 (``1.0``) and one for the QAM RTL with every reset of Registers without reset (test plan), run with ``SYNTH_TOPS="irb_chan irb_prep irb_harq irb_code" make synth BUILDS=large``.
irb_chan grows by its QAM front and its wider merge stages, irb_prep by the QAM constants it selects, irb_harq by its QAM sums, decisions and paced reads, and irb_code by the constants of two more modulations, and all four keep more than the 500 ps floor of Slack floor.
irb_prep's ``slots`` row is that QAM RTL, which took every slot's constants of all three modulations, and its last row holds one set per context (see irb_prep), run with ``SYNTH_TOPS="irb_prep irb_core" make synth BUILDS=large``.
On the QAM RTL the lowest port-to-port path of irb_harq is +567.0 ps (``i_rst_n`` to ``o_done_detail`` and ``o_done_error``) and of irb_code +668.4 ps (``i_rst_n`` to ``o_load_ready``), and irb_chan and irb_prep have none. The table of Port-to-port paths is from release 1.0's RTL, and both figures are above its lowest path (+543.6 ps).
The rows of irb_chan and irb_code were run again with the 19-bit reciprocal (``SYNTH_TOPS="irb_chan irb_code" make synth BUILDS=large``, 17 minutes for both).
irb_chan went from 83,942 to 84,285 cells and its worst slack from +711.0 to +633.9 ps, on the same squarer path, which the change does not touch, and its wider reciprocal multiply (``e2_prod_hi_r``) has +750.3 ps.
irb_code went from 180,511 to 181,573 cells with 360 more constant flip-flops and its worst slack from +584.2 to +582.4 ps, and its lowest port-to-port path is now +717.5 ps (``i_rst_n`` to ``o_rd_req_valid``).
irb_code's last row has its row ports registered (see irb_code row reads and Paths between units), run with ``SYNTH_TOPS=irb_code make synth BUILDS=large`` in 14 minutes.
Its row memories lose the write buffers and output registers of ``irb_ram_sp``, so it drops to 136,349 cells and 33,036 um2, and its worst path is still the column map read (+579.2 ps), which the change does not touch.
The unchanged RTL gave the ``recip`` row again on the current constraint.
irb_dma has three: before its register-file RAMs, after them (``RAMs``), and last with its write request buffers.
irb_sched's last three rows are with its convergence input registered (``conv``), then with its table request made from registers alone (``table``, see Planner), and then with the go held inside the unit (see below).
Registering the convergence removed the failing path of the flush row, but the go of either context still reached the table port through the issue and the leave, and failed by more in that run.
A register-file macro counts as one cell with its Liberty area, and the flip-flop share is the flow's area of sequential cells.

==================  =======  =========  ===========  ==========  =============================================
Unit                Cells    Area um2   Setup slack  Hold slack  Worst setup endpoint
==================  =======  =========  ===========  ==========  =============================================
irb_chan (1.0)      31,568   4,209      +1,060.0 ps  +27.3 ps    hard-decision distance square (``square_r``)
irb_chan            84,285   10,376     +633.9 ps    +21.1 ps    hard-decision distance square (``square_r``)
irb_vnu_front       24,240   3,185      +619.8 ps    +27.4 ps    largest raw value (``top_r``)
irb_vnu_back        18,315   2,580      +1,257.4 ps  +34.8 ps    sorter candidate key (``cand_key_r``)
irb_cnu (ring)      505,543  60,507     +785.8 ps    +2.6 ps     bubble candidate of the last forward ECN
irb_cnu             472,016  59,546     +770.8 ps    +2.6 ps     check-node lists (output) from a row descriptor
irb_ecn             13,059   1,619      +811.5 ps    +22.9 ps    running base (``base_r``) from an input list
irb_host (before)   107,600  13,430     +250.2 ps    +21.1 ps    bulk ring's candidate from slot valid (input)
irb_host            113,599  14,074     +562.7 ps    +21.1 ps    urgent ring's result from the stream ID (input)
irb_dma (before)    185,092  25,133     +382.0 ps    +2.6 ps     write request ready (output)
irb_dma (RAMs)      52,946   8,214      +335.4 ps    -2.3 ps     write request ready (output)
irb_dma             54,866   8,471      +550.4 ps    -2.3 ps     AR valid (output) from the reset (input)
irb_out             28,029   3,972      +546.9 ps    +25.3 ps    beat ready (output) from the beat context (input)
irb_prep (before)   32,728   4,569      +1,148.0 ps  +24.6 ps    channel constants register
irb_prep (1.0)      24,288   3,635      +1,163.5 ps  +21.1 ps    parity output register (``o_par``)
irb_prep (slots)    42,996   5,238      +991.7 ps    +21.1 ps    parity output register (``o_par``)
irb_prep            26,509   4,044      +1,173.7 ps  +21.1 ps    parity output register (``o_par``) from a sample count (input)
irb_harq (before)   436,553  59,648     +560.1 ps    +21.6 ps    sample data to the core (output)
irb_harq (wide)     570,184  76,607     +285.3 ps    +21.6 ps    running-sum flip-flops of an engine
irb_harq (RAMs)     144,654  22,724     +439.3 ps    +3.7 ps     stream ready (output)
irb_harq (1.0)      169,978  24,724     +543.6 ps    +3.7 ps     result detail (output) from the reset (input)
irb_harq            187,903  26,575     +567.0 ps    +3.7 ps     result detail (output) from the reset (input)
irb_enc             67,500   9,298      +709.8 ps    +2.6 ps     job ready (output) from the reset (input)
irb_code (before)   157,722  34,050     +546.3 ps    +2.6 ps     row table macro address
irb_code (1.0)      159,853  35,462     +546.3 ps    +1.4 ps     row table macro address
irb_code (recip)    181,573  39,068     +582.4 ps    +1.4 ps     column map RAM read data
irb_code            136,349  33,036     +579.2 ps    +1.4 ps     column map RAM read data
irb_sched (before)  150,018  19,841     -236.9 ps    +2.6 ps     prepare row (output) from write-back row (input)
irb_sched (flat)    162,005  21,638     +85.4 ps     not run     table position (output) from the urgent go (input)
irb_sched (flush)   160,784  21,787     -15.5 ps     not run     table position (output) from convergence (input)
irb_sched (conv)    159,999  21,842     -151.3 ps    not run     table slot (output) from the urgent go (input)
irb_sched (table)   162,222  21,871     +40.9 ps     not run     launch (output) from the bulk go (input)
irb_sched           166,055  22,265     +564.4 ps    not run     table position (output) from the issuer's context
irb_dec (before)    403,646  42,353     +783.8 ps    +2.6 ps     syndrome check register (``chk1_old_r``)
irb_dec             342,480  37,003     +808.4 ps    +2.6 ps     decision store register (``store_r``)
==================  =======  =========  ===========  ==========  =============================================

Before the change, 73 % of irb_dma's area was its flip-flop buffers (``irb_ram_ff``), and after its engines were widened 81 % of irb_harq's area was the flip-flop arrays of its two engines (45 % in flip-flops themselves, the rest their write and read multiplexers).
With the running sums, counts and places in four banks of register-file RAMs per engine, irb_harq drops to 22,724 um2, 26 % of it flip-flops, and its largest part is now the two load queues (``irb_harq_load``, 42 %).
irb_dma drops to 8,214 um2 (36 % flip-flops) with its buffers on two 128x64 and eight 32x46 register files, and irb_code grows by 1,412 um2 for the two RAMs of its span computation.
The -2.3 ps of hold slack in irb_dma is a register-file macro's input hold time against a flip-flop that drives it with no logic between, timed with ideal clocks before placement. The flow repairs such hold after the clock tree in irb_dma's layout, and the floorplan runs of ``make synth`` repair it too (see above).
In irb_host 89 % of the area is the two rings, and their first dispatch stages (``irb_host_pick``) alone are 27 %.

irb_harq and irb_dma were not laid out then, so they were held to the 500 ps floor of ``make synth`` (see Slack floor).
In the ``RAMs`` rows irb_harq missed it by its stream ready and irb_dma by its write request ready.
irb_harq formed TREADY from the job's beat count, which it computed from E every cycle (1,116 ps from the clock edge at ``e_r`` to the port), and its core sample write left through the round-robin choice of bank queues (+463.6 ps).
irb_dma's write request ready came from the round-robin arbiter of its write queue, a path of 553 ps from ``i_wr_req_valid`` to ``o_wr_req_ready`` between two ports.
irb_harq now keeps the index of the packet's last beat in a register set at the job's check, and it forms the bank choice of the next core write a cycle ahead, once for a write taken and once for none, so the core's ready only selects between two registered values (see Core writes under irb_harq).
The walk's ready now comes from its state alone, so the engine's length check no longer reaches the sample buffer through the step, and the large build's irb_harq closes at +511.8 ps on the port path from ``i_rst_n`` to ``o_col_col`` (``SYNTH_TOPS=irb_harq make synth BUILDS=large``).
irb_dma gives each write client port a one-request buffer whose empty flag is the port's ready (see irb_dma buffers).
No cycle moved at any port of irb_harq or of irb_top, and at irb_dma's write client ports only the request handshake can come earlier, while every request starts, and every AXI transfer leaves, in the same cycle as before.
irb_harq grows by about 2,000 um2 (9 %), almost all of it in irb_harq_load (the read multiplexers of the rings, the second bank choice and its registers), and irb_dma by 257 um2 for its request buffers.

In these runs both units had their worst path between two ports, from the reset input through the gates that held valids and readies low in reset, and in irb_harq on through the result multiplexer, whose select was the urgent engine's gated result valid.
irb_harq no longer gates its outputs with the reset (see Unit contracts).
The paths between other ports are the ready of a read response (``i_rd_rsp_valid`` to ``o_rd_rsp_ready``, +624.4 ps), the hard-decision and sample valids (``i_init_ready`` and ``i_smp_ready``), the go (``i_expire``), TREADY (``i_strm_last`` and ``i_strm_hold_last``, +756.5 ps) and the job ready (``i_job_ctx``) in irb_harq, and none in irb_dma.

irb_prep loses the per-context copies of the channel constants, which it now reads from irb_code's slot table (43 % of it is flip-flops).
With one set per context again, but only of the job's modulation, it drops from 42,996 to 26,509 cells, because the three-way table select by slot and modulation has moved to irb_core, where it runs once per launch.
Its worst path starts at a lane's receive count from the sample buffer and ends in the lane's constants register, and it has no path between two ports.
The irb_core row is the run with that change, in which the pick's worst path runs from a slot table input to the pick register (+1,365.4 ps, read from the run's netlist with OpenSTA).
The core's worst path, from ``i_go_ctx`` to ``o_init_ready``, does not pass through the pick, and its logic is unchanged.
It gave +802 ps in the earlier run of this level, which was not repeated on the RTL just before the change.
That path and ``i_go_valid`` to ``o_init_ready`` (+805.1 ps) are irb_core's only paths between two ports.
The split scheduler with the flush (the ``flush`` row, flattened like the ``flat`` row) has 45 % of its area in flip-flops and fails by 15.5 ps on a path from the convergence input (``i_conv_valid``) to the table read position (``o_tab_pos``), which the flush and the converging stop now put between two ports, with 40 % of the period for the path inside the unit.
Registering the convergence input in the scheduler would take that path out at the cost of one cycle on the converging flush, and the flush cycle and the planner would move with it. It is not done. With the old decisions carried down the pipelines, irb_dec no longer reads its store once per lane and drops from 42,353 to 37,003 um2; irb_core above it has not been run again.

irb_sched used to fail on a path from the write-back row input (``i_wb_row``) through the column interlock to the prepare row output (``o_prep_row``), with no register between its ports, and the unit's constraint gives such a path only 40 % of the period (the ``before`` row, a hierarchical run).
The scheduler now clears its busy bits from its own record of the rows in flight, formed one cycle ahead, because every row in flight has the same L_row and rows write back in issue order exactly L_row after their issue.
The write-back ports only feed an assertion that checks the record, and the announcements made at an issue leave from registers.
No event moved, so START_LAT, the issue rule and the planner are unchanged.
The ``flat`` row is the flattened run with netlist timing that ``make synth`` now makes for irb_sched, because the hierarchical run takes over two and a half hours here, against 20 minutes flattened.
Its worst path runs from the urgent go input to the table position output, again between two ports, with 85 ps to spare.

In the ``table`` row the go still came from a flip-flop in irb_core, through the issue and the leave to the launch output, and passed by only 40.9 ps.
irb_sched is too large to be laid out here at full size, so it is held to the 500 ps floor (see Slack floor).
The go flip-flop of each context is now in irb_sched (see Start and status), so the go path starts inside the unit and its launch and table outputs have 70 % of the period.
That alone gave +331.7 ps, with the issuer's context register fanning out to both contexts' busy and touched bits on its way to the first-touch output, and with the write-back input reaching the launch and stop outputs through the count of rows in flight (+402.5 ps).
So the scheduler now also takes its write-backs from its own record, as it already did the columns they free, checks the head row against both contexts and selects the active one last, and decides a launch on the stops of a cycle without an issue, which is all that the wait state sees.
No event moved, at irb_core's ports or inside the unit, and irb_sched has no path from an input to an output any more.
Its worst path (the last row) runs from the issuer's context register through the planners' read requests to the table position output.

Before the level copies described below (the ring row), the check node's worst path started at a level's row descriptor, fanned out through the slot and row-weight selection of the ECN inputs and ended in the bubble candidate register of the last forward ECN.
The level copies take the slot selection out of that path, and its worst path now ends at its list output (+836 ps after the change, +771 ps on the current RTL).
They save 37,914 cells (7.5 %) but only 1,174 um2 (1.9 %), because the saved multiplexers are small cells and the added level copies are flip-flops.
After synthesis its 18 ECNs are 57 % of its area (1,892 um2 each), and the level copies and the selection of ECN outputs are most of the rest.

Most of a channel generator is its flip-pattern merge chain (67 % of its area).
The three stages that hold the full n_m + 1 patterns take 570 um2 each.
The sorters are a third of each VNU lane.
Every pipeline has one generator, one VNU front and one VNU back per lane, so in the large build these three units come 32 times.
By area the largest contributors of the large build are the check nodes (four), the channel generators and the VNU fronts (32 each).

Summed over their instances, the units of the table above (irb_ecn only inside the check nodes) come to about 713,000 um2 in the large build: the four check nodes 238,184 um2 (33 %), the 32 channel generators 134,400 um2 (19 %), the 32 VNU fronts 102,112 um2 (14 %) and the 32 VNU backs 82,560 um2, then irb_dec, irb_code, irb_harq, irb_sched, irb_host, irb_enc, irb_dma, irb_out and irb_prep.
The sum leaves out the core's own storage (posterior banks, edge memories, sample and decision buffers) and the glue of the levels, which are not run as units.
The small build has two check nodes and 12 lanes of each of the three lane units, whose small-build areas are not run, so its sum is only bounded by the large-build areas of those counts, about 395,000 um2, with the same three largest contributors.

What would shrink the three largest:

* The check node: its 18 ECNs are 57 % of it, and a network with fewer ECNs, each reused by several levels of a row in turn, would trade that area for check-node latency and so for L_row.
* The channel generators: a generator works only at a column's first touch, that is, in a job's first iteration, so one generator per two lanes (or per pipeline, time-shared) would serve the same announcements at twice the interval, at the cost of START_LAT and the announcement spacing.
* The VNU fronts: a third of each lane is its sorter, which a sorter over fewer candidates (truncating the extrinsic list earlier) would shrink, at some cost in accuracy that the model would have to measure.

None of these is built.

Slack floor
~~~~~~~~~~~

A unit that is laid out here at its own size is signed off on its routed timing at both corners (see Layout), and its synthesis run must only close with no negative setup slack.
The other units, whose layouts are at reduced sizes, and the levels above them, which are not laid out, are signed off at full size on the timing of ``make synth``.
Each of them must close there with at least 500 ps of setup slack and with no negative hold slack at either corner.
That is about what the laid-out units lost between synthesis and routing at the slow corner, where the wires, the clock tree and its skew add delay that synthesis does not see.
The floor is an estimate from those losses and not a routed figure.
Each row below compares the two runs of the same RTL.

==============  ===============  ======================  ========
Unit            ``make synth``   ``make pnr``, WC setup  Loss
==============  ===============  ======================  ========
irb_vnu_front   +825.1 ps        +327.6 ps               497.5 ps
irb_vnu_back    +1,259.1 ps      +839.1 ps               420.0 ps
irb_prep        +1,163.5 ps      +704.8 ps               458.7 ps
irb_out         +496.9 ps        +77.5 ps                419.4 ps
irb_ecn         +811.5 ps        +671.8 ps               139.7 ps
irb_vnu_front   +619.8 ps        +247.7 ps               372.1 ps
irb_chan        +1,060.0 ps      +687.9 ps               372.1 ps
irb_out         +546.9 ps        +333.4 ps               213.5 ps
irb_dma         +550.4 ps        +277.1 ps               273.3 ps
==============  ===============  ======================  ========

The first five rows are runs on the RTL before this release's timing changes, and in them the four larger units (20,000 to 34,000 cells after layout) lost 420 to 500 ps and irb_ecn (14,225 cells) lost 140 ps.
irb_out's row among them had the port delays on the ideal clock.
The last four rows are the release RTL with the reference pin, on which irb_vnu_front, irb_chan, irb_out and irb_dma lost 213 to 372 ps.
The floor applies to a run's worst path, whether it starts and ends at a register or at a port, and whether the run is timed at the floorplan or on its netlist.
In a level run it also covers every path between two units, timed on their models (see Port-to-port paths).
The third column of ``syn/synth_runs.txt`` gives each run's sign-off (``synth`` or ``layout``), ``syn/synth.sh`` accepts a ``layout`` run only when ``syn/pnr_units.txt`` lays out the unit at that size, and ``syn/check_flow.py`` holds the 500 ps (``SYNTH_FLOOR_PS``).
The runs signed off on synthesis are every level, irb_cnu, irb_chan, irb_dec, irb_sched, irb_host, irb_harq and irb_code in both builds, irb_enc in the large build, and the small build's irb_vnu_front, irb_vnu_back and irb_out, whose large netlists are the ones laid out.

irb_host fell below the floor on the current RTL, at +250.2 ps, on a path from a slot's valid bit (``i_slot_valid``) through the urgent ring's engine checks, which hold the bulk ring's HARQ offer in the same cycle, and the bulk ring's engine checks to the candidate register of its first dispatch stage (``irb_host_pick``).
The first stage now picks the next candidate twice, once with the entry being dispatched in this cycle and once without it, and the dispatch decision only selects between the two at the candidate registers.
The function is the same: a Yosys equivalence check of the old and the new ``irb_host_pick`` (``equiv_simple`` and ``equiv_induct``) proved them equal for both rings in both builds, and it is not part of any make target.
The bulk ring's candidate now closes at +564.9 ps and irb_host at +562.7 ps, on a path from the stream ID input (``s_axis_tid``) to the urgent ring's result register, for 644 um2 more.
irb_host_dec forms the late flag of the go hold-back (``go_late_r``) from the job register alone and from the same deadline difference as the due flag, so neither the dispatch nor a timestamp increment comes ahead of its adder, and the large build's irb_host closes at +553.3 ps on that same kind of path (``SYNTH_TOPS=irb_host make synth BUILDS=large``).

Port-to-port paths
~~~~~~~~~~~~~~~~~~

A combinational path from an input port to an output port has only 40 % of the period inside the unit, because the port delays give 30 % to each neighbour, and after layout it also carries the wires at both ends.
``make synth`` lists every such path of a run with the worst slack of each pair of ports, and the table gives them for the large build's units.
A unit run shows only that the unit keeps inside its own 70 % of the period from a port to a register, or its 40 % between two ports.
Most start at the reset, because most units gate their valid and ready outputs with ``i_rst_n`` so that these are low throughout reset (see Unit contracts).
The others are ready or acknowledge outputs that answer a valid, a request or a context offered in the same cycle, and irb_host's input stream, which is passed to the core without a register.

========  ====================  ===================  ===========
Unit      From                  To                   Setup slack
========  ====================  ===================  ===========
irb_out   ``i_beat_ctx``        ``o_beat_ready``     +546.9 ps
irb_out   ``i_rst_n``           ``m_axis_tvalid``    +672.9 ps
irb_out   ``i_rst_n``           ``o_job_ready``      +716.7 ps
irb_out   ``i_rst_n``           ``o_wr_req_valid``   +718.6 ps
irb_out   ``i_beat_valid``      ``o_beat_ready``     +773.9 ps
irb_out   ``m_axis_tready``     ``o_beat_ready``     +776.3 ps
irb_out   ``i_job_ctx``         ``o_job_ready``      +804.5 ps
irb_out   ``i_rst_n``           ``o_wr_data_valid``  +830.6 ps
irb_host  ``i_rst_n``           ``s_axil_wready``    +668.4 ps
irb_host  ``s_axil_awvalid``    ``s_axil_wready``    +671.1 ps
irb_host  ``s_axil_wvalid``     ``s_axil_wready``    +672.5 ps
irb_host  ``i_rst_n``           ``s_axil_awready``   +700.0 ps
irb_host  ``s_axil_awvalid``    ``s_axil_awready``   +702.7 ps
irb_host  ``s_axil_wvalid``     ``s_axil_awready``   +704.1 ps
irb_host  ``i_rst_n``           ``s_axil_arready``   +712.8 ps
irb_host  ``s_axil_arvalid``    ``s_axil_arready``   +719.3 ps
irb_host  ``i_rst_n``           ``s_axil_bvalid``    +725.9 ps
irb_host  ``i_rst_n``           ``s_axil_rvalid``    +768.2 ps
irb_host  ``i_strm_ready``      ``s_axis_tready``    +791.8 ps
irb_host  ``i_rst_n``           ``s_axis_tready``    +807.5 ps
irb_host  ``s_axis_tvalid``     ``o_strm_valid``     +857.2 ps
irb_host  ``i_rst_n``           ``o_irq``            +866.7 ps
irb_host  ``s_axis_tdata``      ``o_strm_data``      +867.4 ps
irb_host  ``s_axis_tlast``      ``o_strm_last``      +867.4 ps
irb_enc   ``i_rst_n``           ``o_job_ready``      +709.8 ps
irb_enc   ``i_rst_n``           ``o_done_valid``     +760.9 ps
irb_enc   ``i_rst_n``           ``o_rd_rsp_ready``   +809.4 ps
irb_enc   ``i_rst_n``           ``o_rd_req_valid``   +810.6 ps
irb_enc   ``i_rst_n``           ``o_wr_data_valid``  +813.7 ps
irb_enc   ``i_rst_n``           ``o_wr_req_valid``   +816.2 ps
irb_enc   ``i_rst_n``           ``o_row_req``        +836.7 ps
irb_enc   ``i_rst_n``           ``o_col_req``        +837.6 ps
irb_code  ``i_tab_slot``        ``o_pass_ack``       +745.3 ps
irb_code  ``i_pass_slot``       ``o_pass_ack``       +745.8 ps
irb_code  ``i_tab_req``         ``o_pass_ack``       +761.6 ps
irb_code  ``i_rst_n``           ``o_load_ready``     +766.0 ps
irb_code  ``i_rst_n``           ``o_rd_rsp_ready``   +768.0 ps
irb_code  ``i_rst_n``           ``o_done_valid``     +770.7 ps
irb_code  ``i_rst_n``           ``o_pass_rvalid``    +776.2 ps
irb_code  ``i_rst_n``           ``o_rd_req_valid``   +776.3 ps
irb_code  ``i_rst_n``           ``o_slot_valid``     +777.5 ps
irb_code  ``i_pass_req``        ``o_pass_ack``       +820.2 ps
irb_code  ``i_rst_n``           ``o_pass_ack``       +822.1 ps
irb_harq  ``i_rst_n``           ``o_done_detail``    +543.6 ps
irb_harq  ``i_rst_n``           ``o_done_ctx``       +579.7 ps
irb_harq  ``i_rst_n``           ``o_done_error``     +590.9 ps
irb_harq  ``i_rd_rsp_valid``    ``o_rd_rsp_ready``   +624.4 ps
irb_harq  ``i_rst_n``           ``o_init_valid``     +660.4 ps
irb_harq  ``i_rst_n``           ``o_smp_valid``      +669.5 ps
irb_harq  ``i_rst_n``           ``o_done_valid``     +679.6 ps
irb_harq  ``i_rst_n``           ``o_go_valid``       +686.3 ps
irb_harq  ``i_rst_n``           ``o_job_ready``      +687.3 ps
irb_harq  ``i_rst_n``           ``o_col_col``        +714.2 ps
irb_harq  ``i_rst_n``           ``o_col_slot``       +714.2 ps
irb_harq  ``i_rst_n``           ``o_rd_req_valid``   +719.0 ps
irb_harq  ``i_rst_n``           ``o_col_req``        +734.3 ps
irb_harq  ``i_init_ready``      ``o_init_valid``     +739.8 ps
irb_harq  ``i_rst_n``           ``o_go_ctx``         +739.9 ps
irb_harq  ``i_expire``          ``o_go_valid``       +742.8 ps
irb_harq  ``i_init_ready``      ``o_smp_valid``      +752.2 ps
irb_harq  ``i_strm_last``       ``o_strm_ready``     +756.5 ps
irb_harq  ``i_strm_hold_last``  ``o_strm_ready``     +762.2 ps
irb_harq  ``i_rst_n``           ``o_rd_rsp_ready``   +765.5 ps
irb_harq  ``i_expire``          ``o_go_ctx``         +775.9 ps
irb_harq  ``i_job_ctx``         ``o_job_ready``      +805.7 ps
irb_harq  ``i_rst_n``           ``o_wr_data_valid``  +816.5 ps
irb_harq  ``i_rst_n``           ``o_wr_req_valid``   +817.7 ps
irb_harq  ``i_rst_n``           ``o_strm_ready``     +817.8 ps
irb_harq  ``i_smp_ready``       ``o_init_valid``     +849.3 ps
irb_dma   ``i_rst_n``           ``m_axi_arvalid``    +550.4 ps
irb_dma   ``i_rst_n``           ``o_rd_rsp_valid``   +553.1 ps
irb_dma   ``i_rst_n``           ``o_wr_data_ready``  +577.3 ps
irb_dma   ``i_rst_n``           ``o_wr_req_ready``   +638.1 ps
irb_dma   ``i_rst_n``           ``m_axi_wvalid``     +665.6 ps
irb_dma   ``i_rst_n``           ``o_rd_req_ready``   +726.1 ps
irb_dma   ``i_rst_n``           ``m_axi_awvalid``    +791.4 ps
irb_dma   ``i_rst_n``           ``m_axi_bready``     +867.4 ps
irb_dma   ``i_rst_n``           ``m_axi_rready``     +867.4 ps
========  ====================  ===================  ===========

irb_chan, irb_vnu_front, irb_vnu_back, irb_cnu, irb_ecn, irb_prep, irb_dec and irb_sched have none.
irb_harq's and irb_dma's rows come from their own runs of the same flow steps with an OpenSTA report of the same paths, before ``syn/port_paths.tcl`` was part of ``make synth``, and irb_sched's from a check of its flattened netlist that found no path from an input to an output.
Every listed path closes with more than 500 ps inside its unit.
The closest is irb_out's beat ready, which answers the context of the offered beat with the state of that context's buffer.
irb_code's rows are from release 1.0's RTL. Its row ports are now registered (see Paths between units), so ``i_tab_req``, ``i_tab_slot`` and ``i_pass_slot`` no longer reach ``o_pass_ack``, and its port-to-port paths are those from the reset and ``i_pass_req`` to ``o_pass_ack`` (+739.8 ps) and from the reset to the six other outputs that it gates (``o_load_ready``, ``o_rd_req_valid``, ``o_rd_rsp_ready``, ``o_done_valid``, ``o_slot_valid`` and ``o_pass_rvalid``).

Paths between units
~~~~~~~~~~~~~~~~~~~

Each unit is timed with 30 % of the period outside every port, so a path from a register in one unit to a register in its neighbour closes in both runs as long as each side stays inside the 70 % that the other side's run gives it.
When both sides use more than that, the two runs together allow the path up to 140 % of the period, and only a run that times the units together finds it.
We fix such a path by making one end of it leave from a register or enter one, in the unit where that moves no event.

The scheduler's table request was the first such path.
``o_tab_pos`` leaves irb_sched through the planners' requests and the port choice at 990 ps (the irb_sched row, +564.4 ps against the 1,555.4 ps it may take).
irb_code took ``i_tab_slot`` and ``i_tab_req`` through the per-slot choice to the row memory's address with +701.1 ps from its 666.6 ps input delay on the unchanged RTL and the current constraint, so the inputs had to arrive by 1,367.7 ps, and joined to the scheduler the path had about +378 ps before wires and clock tree.
irb_code now registers the table request and reads the row memory in the next cycle, with the memory's output as the port (see irb_code row reads), so the row still arrives two cycles after its request.
The table inputs are required at 2,175.1 ps (``i_tab_req``) and 2,201.6 ps (``i_tab_slot``, ``i_tab_pos``), which leaves the joined path about +1,185 ps.
``o_tab_row`` and ``o_tab_cols`` arrive at 378.9 ps as before, from the slot choice of the row, and the macro's own output (218 ps after the clock) is earlier than that.
The pass rows (``o_pass_row``, ``o_pass_cols``) arrive at 377.3 ps, so every row output stays well inside the 666.6 ps that the runs of irb_sched, irb_dec and irb_enc assume at their inputs.

The second was a loop through four units in one cycle.
irb_code acknowledged a pass read only when the scheduler's table request of the same cycle was not for its slot, and irb_code_arb passed that ack on to the syndrome pass of irb_dec or to irb_enc's parity, so a path ran from the scheduler's port logic through irb_code and irb_code_arb into the clients' row counters.
irb_code_arb is synthesized only inside irb_top's level, where all of these ends are black boxes, so no run timed it.
The pass hold takes the scheduler out of that loop, because ``o_pass_ack`` now depends only on ``i_pass_req`` and on flip-flops, and the clients' requests leave from their own registers.
No cycle moved at irb_code's ports, at irb_sched's or at the clients', except the ack of a pass read that meets table reads of its slot, which now comes as soon as the hold is free, while its row comes in the same cycle as before.

The level runs now time such paths whole, on the units' timing models (see Synthesis and timing), and hold each of them to the level's floor.
Both paths above meet only in the irb_top run, which holds irb_sched (inside irb_core's model), irb_code, irb_code_arb and irb_enc together.

Area reductions
~~~~~~~~~~~~~~~

The channel generator formed the hard-decision distance as the sum of m squares in parallel.
The back end only takes that sum 13 cycles after the symbol arrives, so it is now summed one bit per cycle through a single squarer.

The merge chain used to sum flip costs k ``|Y_i|`` in every pattern.
It now sums the magnitudes ``|Y_i|`` and a new back-end stage multiplies each pattern's sum by k, taken out of the start hold, so CHAN_LAT is unchanged.
With k of 1 or more the pattern order and its ties are the same, and a symbol with k = 0 gets a fixed list whatever the order, so the output is bit-identical.
This removes m multipliers and narrows every merge buffer entry by four bits.

The check node held the input lists of a row in a ring of four row slots, and each of its levels read its row's slot through a 4:1 multiplexer of all lanes (3,576 bits in the large build).
Each level now keeps its own copy of the lists, loaded from the intake on the row's first level and from the level above otherwise.
This saves the multiplexers but adds two levels' worth of flip-flops.
With the flow the check node dropped from 505,543 to 467,629 cells and from 60,507 to 59,333 um2 (472,016 cells and 59,546 um2 on the current RTL, table above).
The level inputs of every ECN now come straight from flip-flops.

The figures are generic gates after ``yosys synth -flatten -noabc`` (``syn/area.sh large irb_chan irb_cnu``), before and after the change.

==========  ==================  ==================  ==================  ==================
Unit        Cells before        Cells after         Flip-flops before   Flip-flops after
==========  ==================  ==================  ==================  ==================
irb_chan    30,466              20,707              5,285               4,463
irb_cnu     297,376             276,666             49,225              56,283
==========  ==================  ==================  ==================  ==================

Layout
------

``make pnr`` lays out every unit of the block, one layout per line of ``syn/pnr_units.txt``, through the same flow, config (``syn/config.mk``) and constraint (``syn/constraint.sdc``) as synthesis, on to placement, the clock tree, routing and the final report.
Each layout flattens its unit in synthesis and runs in a folder of its own, ``build/pnr/<unit>_<build>``, apart from the unit's run of ``make synth`` in ``build/flow``, because the flow does not notice a changed setting in a folder it has already run in.
``make gls`` synthesizes the large build's unit netlists the same way and in the same folders.
``syn/pnr.sh`` then times the routed unit at the slow (WC) and the fast (BC) corner on its extracted parasitics (``syn/corners.tcl``, which fails without ``6_final.spef``), and ``syn/check_flow.py`` fails the unit on a missing report or figure, on negative setup or hold slack at either corner, or on any routing DRC violation.
The flow itself stops on a net that detailed routing leaves unrouted.

Seven units are laid out at a shipped size: irb_ecn, irb_vnu_front, irb_vnu_back, irb_prep, irb_out and irb_dma of the large build, and irb_enc of the small build, where it has 32,000 cells against 67,500 in the large build, because its encoder and rate matcher are the same logic over narrower fields and fewer rows.
The other seven have more than 40,000 cells in both shipped builds, up to 472,016 (irb_cnu, large build), which is beyond what this machine routes, so they are laid out at reduced sizes (see Reduced build).
Each unit's full size in either build is signed off on its ``make synth`` run, with at least 500 ps of setup slack and no negative hold slack at either corner (Slack floor), and a layout signs off only its own size.
The small build's irb_dma is the large build's netlist (``syn/synth.sh`` compares the two elaborations before it accepts the sign-off), so its layout is the large build's.
The levels above the units (irb_pipe, irb_core and irb_top) and their own logic, such as irb_code_arb, the sample and posterior stores and the pipelines' RAM wrappers, are timed in ``make synth`` but not laid out.

Layouts run ``PNR_JOBS`` at a time, by default one per 12 GB of free memory, and share the cores (``PNR_CORES``).
A unit of ``PNR_WHOLE`` (irb_dma and the reduced irb_harq and irb_sched, whose detailed routes need 15 to 19 GB) takes the memory lock of ``syn/pnr.sh`` alone and runs on every core, so it waits until no other layout runs and no other layout starts while it runs.
``PNR_UNITS`` selects layouts by name (``make pnr PNR_UNITS="irb_out irb_enc:small irb_cnu:reduced"``).

Reduced build
~~~~~~~~~~~~~

The reduced build (``rtl/irb_reduced.f`` with ``rtl/cfg/irb_cfg_reduced_pkg.sv``) exists for layout alone.
It keeps the GF(64) logic of the small build and lowers the sizes that set most of the large units' area.
The knobs are constants of the configuration package that the other packages and units read, and the shipped builds hold each at the value the block had as a fixed constant, so both shipped builds elaborate to the same netlists as before the knobs (Yosys elaborations of every unit and level of both builds, compared byte by byte).

Its code sizes are those of a short GF(64) code on two pipelines (N_MAX 48, M_MAX 24, E_MAX 96, DC_MAX 4, DV_MAX 2 and BANK_DEPTH 16), and the knobs below are lowered with them.

==========================  =======  =======  ==================================================================
Knob                        Shipped  Reduced  What it sizes
==========================  =======  =======  ==================================================================
LIST_CAP_GF64, _GF256       16, 24   4, 6     list cap n_m, so the lists of every unit that carries them
PATTERN_SUM_W               16       7        flip-pattern sums of the channel generator
COUNT_LIMIT                 15       3        receive counts with channel constants (irb_code, irb_prep, irb_harq)
RAM_FF_BITS_MAX             4,096    2,048    largest array kept in flip-flops, so irb_code's row tables stay macros
JOB_WINDOW                  8        2        job window of each host ring
DECODE_FIFO_DEPTH           4        2        irb_host_dec's status and output index FIFOs
DOORBELL_LOG_DEPTH          16       4        doorbell log of each ring
PENDING_LOADS               4        2        table loads held by irb_host_loads
STREAM_QUEUE_DEPTH          4        2        stream jobs queued in the urgent ring
SEQUENCE_W                  16       8        sequence numbers
SAMPLE_LANES                3        2        symbols per cycle from irb_harq into the core
HARQ_ACCUMULATOR_BANK_W     2        1        accumulator banks of each irb_harq engine
HARQ_WORD_QUEUE_DEPTH       4        2        irb_harq's word queue
HARQ_BANK_QUEUE_DEPTH       4        2        irb_harq's bank queues
HARQ_WRITE_BACK_DEPTH       4        2        irb_harq's write-back queue
==========================  =======  =======  ==================================================================

A reduced unit has every kind of logic of the full-size one, every pipeline stage, port and register kind, and only fewer copies, shallower queues, narrower lists and fewer entries.
Its critical paths are therefore the same paths as at full size, with the multiplexers and searches that scale with a knob shallower.
irb_chan's worst paths (the hard-decision distance square and the reciprocal multiply) do not depend on any knob and keep their full width, the check node keeps all six ECNs of row weight 4 with both scalers and the 64-bit flag vectors, and irb_code's row tables are RAM macros as at full size.
Note that the reduced build is not a working configuration: a row of n_m + 2 = 6 cycles is shorter than the check node's level lag and the channel generator's front, and the pattern sums can wrap, so it is never simulated, and a reduced layout shows only that the unit's kinds of logic place, route and close timing at 450 MHz.
irb_harq stays at about 50,000 cells even reduced, because each of its two engines carries the 128-bit bus and samples of eight sums, so ``make pnr`` lays it out whole, with the machine's memory to itself.

Port delays
~~~~~~~~~~~

A unit's port delays stand for the neighbouring unit across each port, whose registers hang on the same clock tree as the unit's own.
The constraint therefore takes every port delay from the clock pin of one of the unit's flip-flops (``-reference_pin``, the first flip-flop the timer lists), so the neighbour launches and captures with the propagated insertion delay of that pin at each corner.
Before the clock tree exists the pin has no latency, so in ``make synth`` the delays count from the ideal edge.
The same budgets apply to every port of every unit and to the outer ports of each level.

=====================  ===================  ================================================================
Constraint             Value                Meaning
=====================  ===================  ================================================================
input delay, max       667 ps (30 %)        the neighbour's clock-to-output and logic before the port
output delay, max      667 ps (30 %)        the neighbour's logic and setup after the port
input delay, min       20 ps                a driver holds its output until 20 ps after the edge
output delay, min      -20 ps               every output holds until 20 ps after the edge
driving cell           BUFx2_ASAP7_75t_R    drives every input (the platform's ``ABC_DRIVER_CELL``)
output load            3.898 fF             on every output (the platform's ``ABC_LOAD_IN_FF``)
=====================  ===================  ================================================================

The two hold budgets are one promise seen from both sides, so an output that holds until 20 ps after the edge meets every input that expects its driver to.
The setup budgets do not pair up, because each side of a boundary gets 70 % of the period in its own run.

Not every port meets a register on the other side.
Some paths pass through a unit from an input to an output in one cycle (irb_code answers ``i_pass_req`` on ``o_pass_ack``, see Port-to-port paths), and irb_harq's column request (``o_col_col``) passes through irb_code_arb into the address of irb_code's column RAM (``i_col_col``).
A unit run holds its own part of such a path to the budgets above and no more.
Inside a level the units meet on their timing models with no port delay between them, and the level run times the joined path against the whole period, through every unit that it crosses.
irb_top's level, for example, holds irb_code_arb and the pass-port loop, from a client's request through irb_code_arb to irb_code and back to the client in one cycle.

With the delays on the ideal clock instead, every input that goes straight into a register fails hold after the clock tree by the whole insertion delay.
irb_vnu_front then had 1,223 such endpoints at up to -188 ps and irb_vnu_back 1,006 at up to -166 ps, and the flow's hold repair stopped at its buffer limit in both.
irb_out, laid out that way, passed with 3,447 hold buffers, about a tenth of its cells.
The skew between the reference pin and the other registers is still timed, and the hold repair after the clock tree covers it.
With the reference pin that repair finds no hold violation at all in irb_vnu_front and irb_vnu_back.

At release 1.0 irb_prep had 7,875 port bits, about twice the pin positions of its die at 40 % utilization with the flow's spacing of two tracks, so its layout below placed them one track apart on a die at 30 %.
With one set of channel constants per context it has about 5,900, and its pins are now placed one track apart on the default die at 40 %, which gives about 8,400 positions (``syn/config.mk``).

Results
~~~~~~~

Each row is one ``make pnr PNR_UNITS=<unit>`` run.
Slacks are the worst over all paths at each corner after routing, and run time and peak memory are the flow's own totals for the run on two to four cores of a loaded machine.

===================  ======  ========  ===========  =========  ========  =========  ========  ===  ========  ===========
Unit                 Cells   Area um2  Utilization  WC setup   WC hold   BC setup   BC hold   DRC  Run time  Peak memory
===================  ======  ========  ===========  =========  ========  =========  ========  ===  ========  ===========
irb_vnu_front        25,362  3,244     41.5 %       +247.7 ps  +47.0 ps  +1,137 ps  +25.6 ps  0    14 min    8.4 GB
irb_vnu_front (new)  25,363  3,241     41.5 %       +253.2 ps  +56.5 ps  +1,067 ps  +32.5 ps  0    102 min   8.1 GB
irb_vnu_back         20,144  2,712     42.6 %       +839.1 ps  +49.0 ps  +1,218 ps  +28.3 ps  0    66 min    6.7 GB
irb_vnu_back (new)   20,410  2,743     42.5 %       +876.4 ps  +57.7 ps  +1,216 ps  +33.5 ps  0    198 min   6.5 GB
irb_prep             32,924  4,329     35.8 %       +704.8 ps  +49.1 ps  +1,139 ps  +29.2 ps  0    174 min   12.7 GB
irb_prep (new)       33,752  4,727     45.6 %       +577.7 ps  +50.1 ps  +1,042 ps  +30.3 ps  0    partial   partial
irb_ecn              14,225  1,716     42.8 %       +671.8 ps  +65.0 ps  +1,143 ps  +34.2 ps  0    42 min    5.1 GB
irb_ecn (new)        14,534  1,745     43.2 %       +640.9 ps  +70.0 ps  +1,132 ps  +34.8 ps  0    190 min   6.3 GB
irb_out              30,186  4,166     41.4 %       +333.4 ps  +44.5 ps  +633.5 ps  +25.7 ps  0    32 min    9.6 GB
irb_out (new)        30,214  4,194     41.0 %       +358.9 ps  +54.9 ps  +710.0 ps  +33.4 ps  0    68 min    10.2 GB
irb_chan             30,724  4,159     41.0 %       +687.9 ps  +55.0 ps  +1,269 ps  +33.4 ps  0    17 min    10.1 GB
irb_enc, small       32,359  4,454     41.6 %       +544.9 ps  +4.6 ps   +710.4 ps  +9.6 ps   0    18 min    10.7 GB
irb_enc small (new)  32,723  4,472     41.6 %       +567.7 ps  +30.6 ps  +718.3 ps  +21.5 ps  0    partial   10.3 GB
irb_dma              57,002  8,900     42.0 %       +277.1 ps  +1.5 ps   +637.4 ps  +8.1 ps   0    30 min    18.9 GB
irb_dma (new)        57,300  8,928     42.1 %       +230.5 ps  +32.1 ps  +653.1 ps  +1.9 ps   0    partial   18.7 GB
irb_cnu, reduced     26,231  3,578     41.1 %       +729.7 ps  +30.5 ps  +1,148 ps  +22.0 ps  0    95 min    8.5 GB
irb_code, reduced    29,157  6,814     41.9 %       +406.0 ps  +44.4 ps  +751.7 ps  +13.5 ps  0    101 min   11.1 GB
irb_host, reduced    31,272  4,238     42.4 %       +359.1 ps  +45.0 ps  +733.9 ps  +21.6 ps  0    partial   10.0 GB
irb_chan, reduced    29,090  3,775     40.4 %       +345.9 ps  +57.8 ps  +1,264 ps  +30.7 ps  0    65 min    9.2 GB
irb_dec, reduced     25,990  3,006     40.6 %       +506.2 ps  +41.5 ps  +1,029 ps  +30.2 ps  0    83 min    9.0 GB
irb_sched, reduced   44,520  6,245     41.2 %       +377.8 ps  +30.5 ps  +1,019 ps  +21.6 ps  0    partial   15.4 GB
===================  ======  ========  ===========  =========  ========  =========  ========  ===  ========  ===========

irb_out was first laid out with the port delays on the ideal clock (33,685 cells, 3,447 of them hold buffers, WC setup +77.5 ps), and its row is now the run with the reference pin on the current RTL, which needs no hold buffers and keeps 333 ps of setup slack at WC.
The rows of irb_vnu_front and irb_chan are their runs on the release RTL, with their sums reset, on four cores. Their earlier runs, before that reset, gave +327.6 ps at WC in 90 minutes on two cores (irb_vnu_front) and +790.1 ps in 55 minutes on three (irb_chan).
irb_prep's run stopped once in detailed placement and went on from there, on three cores from that step, and 132 of its 174 minutes are detailed routing, which ends with no violation. Its 7,875 pins at one track apart are routed without a DRC violation.
irb_ecn ran on three cores and is laid out at the large build's default parameters (BANKS 2, unscaled), while the check nodes hold it at BANKS 3, scaled and unscaled.
The ``new`` rows are the current RTL on the current constraint, with paired hold budgets, a driving cell and an output load (see Port delays), irb_ecn and irb_vnu_back on two cores and the others on three, of a machine shared with synthesis runs and tests.
The first run of irb_prep on it was stopped in detailed routing when the machine ran out of memory (at 11.1 GB), and it went on from its global route, so its run time and peak memory are given as partial. irb_out's row is its run on four cores with its beat ready taken from each context's own state.
irb_dma's new row is the first layout with the hold repair's 20 ps margin (``HOLD_SLACK_MARGIN`` in the Makefile's ``PNR_FLOW``), on six cores for its detailed routing (68 minutes of a run whose stages waited on other layouts, so its whole run time is not given). Its run without the margin ended with -7.3 ps of hold at BC, from a read-data register to a register-file macro's write data, because the routed clock net of a leaf that drives four macros' clock pins added 64 ps of wire delay after the repair had left the path at zero. With the margin the repair inserts 566 hold buffers, and the layout has +1.9 ps at BC. irb_out, irb_vnu_front, irb_vnu_back, irb_prep and irb_ecn were laid out before the margin, with their hold repaired to 0 ps.
irb_enc's new row is with the 20 ps hold margin, on four cores for its detailed routing (57 minutes, which ended at 0 violations after passes with up to 6,914), and its earlier run on this constraint was stopped in its second routing pass.
irb_dma's first run reached 16 GB in its detailed routing while a CI run shared the machine, and was stopped by hand when the machine's free memory fell to 1 GB, and its row is the second run, which took the first one's global route and routed it in 17 minutes on six cores, at 18.9 GB.
Its -2.3 ps of hold slack before placement is gone after the clock tree and the flow's hold repair (+1.5 ps at WC, +8.1 ps at BC).

The ``reduced`` rows are the reduced build on the current RTL and constraint, with the hold repair's 20 ps margin, each run by ``make pnr PNR_UNITS=<unit>:reduced`` or by the same steps of ``syn/pnr.sh``, two or three at a time on a machine that also ran ``make synth``.
irb_cnu ran on two cores, irb_code on three, and irb_chan and irb_dec on four, and the hold repair inserted 344 buffers in irb_code, 127 in irb_host, 23 in irb_chan, 7 in irb_sched, 3 in irb_dec and none in irb_cnu.
irb_host's first detailed route was stopped by the machine's memory limit when three routes ran at once, and its row is the second run, which went on from its global route (65 minutes on three cores, 61 of them detailed routing).
irb_sched's first detailed route was stopped the same way at 13.5 GB, and its row is the second run, which went on from its global route alone on eight cores (30 minutes, 26 of them detailed routing, at 15.4 GB).
The reduced irb_harq (51,220 cells after synthesis) has not been laid out, because its detailed route needs the machine to itself for over an hour.
The earlier layouts (irb_ecn, irb_vnu_front, irb_vnu_back, irb_prep, irb_out, irb_dma and the small irb_enc) were not run again after the configuration knobs, which leave those units' netlists unchanged (see Reduced build).
The resets of Registers without reset (test plan) postdate irb_vnu_front's and irb_chan's release 1.0 rows, and irb_chan's current layout is its reduced row.
