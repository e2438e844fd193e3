Fine decision
=============

``alr_fd`` runs the luma reconstruction loop with ``alr_rec``. It takes each macroblock from
``alr_rc``, reads its source from the row buffer and its top line from ``alr_nbr``, predicts
the candidates of every 8x8 block from reconstructed neighbours, costs them with the 8x8
Hadamard SATD plus lambda times the mode bits, and hands runs and decisions to ``alr_rec``.
Once all 32 coefficient words of a macroblock are written it writes the macroblock's luma
record into the coefficient buffer. The unit runs on its own gated clock, enabled by
``o_busy``.

The schedule follows the interlaced block reordering and the probability-based reconstruction
of the 4320p60 H.264/AVC intra-frame encoder chip paper, Section II. Two neighbouring
macroblocks are open at a time and their 8x8 blocks are issued by readiness, so that fine
decision of one block overlaps reconstruction of another. Reconstruction of a block starts on
candidate 0, the one with the lowest coarse SAD, as soon as its prediction exists. A later
candidate enters ``alr_rec`` only when its cost is strictly lower than every earlier cost of
its block, which restarts reconstruction on it, and a candidate that is never the cheapest so
far is never reconstructed. The datapath predicts and costs one candidate per cycle, all 64
samples at once.

======================== ==================================================================
Module                   Contents
======================== ==================================================================
``alr_fd``               Reference selection, predicted mode, block slots, candidate store,
                         transfers to ``alr_rec``, luma record
``alr_fd_fetch``         Macroblock intake (three entries), source and top-line reads, row
                         release
``alr_fd_sched``         Open macroblocks, block choice, commit scoreboard, candidate issue,
                         cost comparison, runs and decisions, port arbitration
``alr_fd_ref``           Intra 8x8 reference filtering, three-tap and two-tap values, DC
``alr_fd_pred8``         Intra 8x8 prediction of one mode
``alr_fd_pred16``        Intra 16x16 prediction, one quadrant per cycle
``alr_fd_satd``          Residual, 8x8 Hadamard transform, SATD and cost
``alr_fd_pkg``           Lambda table, cost and reference types, loop capacities
``alr_loop_pkg``         ``rec_blk_t`` and ``rec_done_t``, shared with ``alr_rec``
======================== ==================================================================

Ports
-----

=========================== ====== =============================================================
Port                        Dir    Meaning
=========================== ====== =============================================================
``i_flush``                 in     Drop all work and return to idle
``o_idle``                  out    Nothing in flight and no macroblock waiting for its record
``o_busy``                  out    Work in this cycle, the clock-gate enable
``i_jobs``                  in     Job parameters (``width_mbs`` of the macroblock's job)
``i_mb_*``                  in     ``loop_mb_t`` from ``alr_rc``
``o_rb_*``, ``i_rb_*``      both   Row buffer luma reads
``o_row_release``           out    One pulse per macroblock row, after its last source word
``o_nbr_*``, ``i_nbr_*``    both   Top-line reads with the ``nbr_syntax_t`` of each word
``o_blk_*``, ``i_blk_*``    both   Runs and decisions to ``alr_rec``
``i_rec_done_*``            in     Commit and written reports from ``alr_rec``
``i_coef_slot_free``        in     Luma part of each coefficient slot is free
``o_info_*``                out    Luma record (``mb_luma_info_t``) and its slot
=========================== ====== =============================================================

Macroblock intake
-----------------

``alr_fd_fetch`` holds three macroblocks in a ring of entries: the two open ones and the next.
It takes a macroblock when an entry is free and the previous one has finished loading, then
issues the 16 luma source reads of the macroblock and, in parallel, up to two top-line reads:
column ``mb_x`` when macroblock B is available and column ``mb_x + 1`` when C is.
``need_addr`` is ``mb_addr - width_mbs`` for the first and one more for the second, so each
read waits in ``alr_nbr`` for the commit of exactly the macroblock it wants. The last byte of
every column ``mb_x`` word is kept as the corner sample of the next macroblock, because the
writer may overwrite that column before the next macroblock is loaded. The row is released
when the last source word of a macroblock with ``last_in_row`` has returned. Entries are
released in order, an Intra 8x8 macroblock with the setup of its block 3 and an Intra 16x16
one with the transfer of its last quadrant.

Each entry reports three states to the scheduler, all set in the cycle in which the word that
completes them is stored.

============ ========================================================================
State        Set when
============ ========================================================================
``taken``    The macroblock is accepted into the entry
``upper``    Source rows 0 to 7 and every top-line word of the macroblock are stored
``loaded``   All 16 source rows and every top-line word are stored
============ ========================================================================

Rows return in request order, one per cycle at best and 4 cycles after their request, so
``upper`` is set 12 cycles after the macroblock is taken when no request waits. The clock stays
on for one cycle after ``upper`` or ``loaded`` is set, so a block waiting on the source can be
set up in that cycle.

In a frame one or two macroblocks wide the top-line reads of a macroblock wait for the
previous macroblock's bottom line, so the next entry finishes loading only after that
macroblock has committed and the loop runs unpaired.

Schedule
--------

Open macroblocks
~~~~~~~~~~~~~~~~

``alr_fd_sched`` opens the oldest macroblock taken when fewer than two are open, its
coefficient slot (the macroblock count modulo 6) is free and the tag it takes has no record
outstanding. Tags rotate through 0 to 3, and the left neighbour of a macroblock is always the
tag before its own. A committed bit for each block of each tag is set by the commit reports of
``alr_rec`` and cleared when the tag is reopened. After a reset or flush the tag before the
first one counts as complete. A macroblock opens before its source is loaded, so the load does
not delay the open, and its blocks wait for the source instead (see below).

When no macroblock is open, the oldest one taken also waits until every loaded macroblock
behind it in the intake has a free slot. On a frame bound by entropy coding ``alr_se`` frees
one slot for each macroblock it codes, and a macroblock opened on each freed slot would run
alone, at twice the loop time of the interlace. Held back, the intake's macroblocks open
together and run interlaced. The wait cannot block ``alr_se``, because a slot that is not free
holds an older macroblock whose luma and chroma parts are both written, which ``alr_se`` codes
without help from the loop. While a macroblock is open, the next one opens as soon as its own
slot is free.

A block is ready when every block it reads has committed and the source it reads is stored.
Blocks 0 and 1 need the ``upper`` state of their entry, blocks 2 and 3 and an Intra 16x16
macroblock need ``loaded``, so block 0 of a macroblock taken into an empty loop starts while
rows 8 to 15 are still being read. A commit counts in the cycle of its report, and the
reported pixels are passed straight to the reference selection, so a waiting block starts in
the report cycle.

======= ========================================= ====================================
Block   Committed blocks needed                   Only when
======= ========================================= ====================================
0       left macroblock block 1                   A is available
1       own block 0
2       own blocks 0 and 1, left blocks 1 and 3   left blocks only when A is available
3       own blocks 0, 1 and 2, left block 3
16x16   left block 3, no block slot in use
======= ========================================= ====================================

For block 3 and for Intra 16x16, left block 3 is needed even where A is not available,
because it keeps the top-line commits in address order as ``alr_nbr`` requires. For Intra
16x16 it also covers left block 1, which commits first in either type.

Each cycle the next block of each open macroblock is checked. When both are ready, the
macroblock not picked last goes first, which gives the nominal order k.0, (k-1).2, k.1,
(k-1).3, (k+1).0, k.2. When no macroblock is taken behind the newer one, the older goes first
instead, because no later block 0 is there to interlace with the newer one's blocks. The older
one's blocks 2 and 3 then lead, which shortens the wait of the newer one's block 2 for them at
the end of the queue, and the first macroblock taken into an empty loop no longer waits while
the next one's blocks 0 and 1 issue their candidates. When only one is ready it is issued. The
older macroblock never depends on the newer one, so the loop always makes progress. The first
macroblock of a row, of a slice or of the next frame has no left neighbour A, so its block 0 is
ready at once and it interlaces with the last macroblock before it like any other pair. Only
its block 3 waits for that macroblock's block 3, which keeps the top-line commits in address
order. A macroblock whose partner is not loaded (the last of the queue, a narrow frame, or a
next macroblock that ``alr_cd`` has not yet produced) and an Intra 8x8 macroblock next to an
Intra 16x16 one issue their blocks alone.

Block slots
~~~~~~~~~~~

An Intra 8x8 block holds one of two block slots from its setup until its decision is sent.
The slot keeps the block's tag and number, its candidates, its predicted mode, lambda(QP), its
8x8 source and the predictions of all its candidates (2,048 bits per slot), so the open
macroblock's entry can move on. A setup also waits until the candidate issue of the previous
block is over, which is one cycle per candidate of that block.

=========== =====================================================================================
Cycle       Step of a block set up in cycle S
=========== =====================================================================================
S           References and predicted mode selected and registered, source and candidates copied
            into the slot
S+1, S+2    Reference filtering (``alr_fd_ref``)
S+3+i       Candidate i issued to ``alr_fd_pred8``, whose prediction enters ``alr_fd_satd`` in
            the same cycle
S+4+i       Prediction of candidate i stored in the slot. Candidate 0 is loaded onto the port
            in this cycle when the port is free
S+5         Candidate 0 offered to ``alr_rec``
S+9+i       Cost of candidate i. A restart on candidate i is loaded onto the port
S+10+i      Restart on candidate i offered to ``alr_rec``
=========== =====================================================================================

Runs go to ``alr_rec`` with the candidate's rank in ``cand``. Candidate 0 is sent unless a
cheaper candidate replaces it while it waits for the port (see below). A cost replaces the
slot's best only when it is strictly lower, so a tie keeps the earlier candidate, and a later
candidate that replaces the best is sent as a restart in the cycle of its cost. The runs of a
block therefore arrive in increasing rank, each cheaper than every candidate before it. A run
that cannot be loaded at once waits in the slot and is sent later from the stored prediction.
If a cheaper candidate arrives before it leaves, it is replaced and never sent, because its
result could never commit. Every block therefore sends its winner, and the first run of a block
is candidate 0 or a candidate cheaper than candidate 0. A block can thus commit a later
candidate after a single run. This happens when ``alr_rec`` holds its input for an Intra 16x16
macroblock (see Reconstruction, Intra 16x16) while the next blocks are set up: the transfer
register keeps the older block's run, and the newer block's candidate 0 is still waiting when
the cost of a cheaper candidate arrives. With the last cost the block is decided: its mode goes
to the record, and a decision (``REC_COMMIT``) naming the best rank is sent once the run of
that rank has been loaded. When the last cost restarts nothing and the port is free, the
decision is loaded in the cycle of that cost. The decision always names the last run sent for
the block, and ``alr_rec`` commits only that run's result. A superseded result never leaves
``alr_rec``, and ``alr_fd`` reads a block only after its commit report.

Transfers
~~~~~~~~~

One transfer register feeds ``alr_rec``. When it is free the scheduler loads, in this order of
priority: an Intra 16x16 quadrant, a restart, a decision, a run waiting in a slot, and
candidate 0 straight from the predictor. Quadrants never meet Intra 8x8 blocks, so a restart
always reaches ``alr_rec`` in the cycle after its cost unless ``alr_rec`` holds the port.
Between the two block slots the older block goes first, so a newer block's runs never delay
the older block's decision. Decisions go ahead of runs because ``alr_rec`` holds an undecided
result in one of its entries until the decision arrives (see Reconstruction, Result entries).
A decision still follows the runs of its own block, because ``alr_rec`` takes a run that
arrives after its block's decision as undecided again.

Intra 16x16
~~~~~~~~~~~

An Intra 16x16 macroblock is set up once, when block 3 of the macroblock before it has
committed and no Intra 8x8 block holds a slot. ``alr_fd_pred16`` forms the DC and plane
parameters in four stages. The first quadrant is launched in the cycle the parameters are ready
and the others follow one per cycle, each prediction waiting in the predictor's output until
the port takes it. No other block is set up until the last quadrant has been loaded.
``alr_rec`` commits the quadrants in the order 1, 3, 0, 2, so the next macroblock's block 0 can
start after the first commit.

Reduced macroblocks
~~~~~~~~~~~~~~~~~~~

A macroblock with ``reduced`` set is taken in as Intra 16x16 with mode DC whatever its coarse
decision: ``alr_fd`` replaces ``i16`` and ``i16_mode`` of the descriptor at its input, so the
schedule, the Intra 16x16 predictor, the luma record and the bottom-row syntax written to
``alr_nbr`` (``i8x8`` at 0) all see Intra 16x16 DC, and the candidates of the coarse decision are
never read. Every transfer of the macroblock to ``alr_rec`` has ``zero`` set, so its levels are
zero, its reconstruction is the prediction, its nonzero flags are 0 and ``cbp_luma`` is 0. The
record carries the QP of the descriptor, which is 51.

Reference samples
-----------------

================ =================== ===================== ====================== =====================
Block            p[-1, 0..7]         p[0..7, -1]           p[8..15, -1]           p[-1, -1]
================ =================== ===================== ====================== =====================
0                left block 1 right  top word, bytes 0-7   top word, bytes 8-15   corner register
1                own block 0 right   top word, bytes 8-15  next word, bytes 0-7   top word, byte 7
2                left block 3 right  own block 0 bottom    own block 1 bottom     left block 1, y = 7
3                own block 2 right   own block 1 bottom    never available        own block 0, x = 7
================ =================== ===================== ====================== =====================

When C is not available, block 1 repeats p[7, -1] as the standard prescribes. Block 3 does the
same always. The block store keeps the right column, bottom row, final mode and nonzero flag of
each block of each tag (2,048 bits of pixels).

``alr_fd_ref`` forms the filtered line of clause 8.3.2.2.1 as 25 samples, ``r[0..7]`` for
p'[-1, 7..0], ``r[8]`` for p'[-1, -1] and ``r[9..24]`` for p'[0..15, -1]. It also forms the
three-tap value ``(r[k-1] + 2 r[k] + r[k+1] + 2) >> 2`` at every ``k`` with the ends repeated,
the two-tap value ``(r[k] + r[k+1] + 1) >> 1`` and the DC value. Every sample of the eight
directional modes is one of these values, so ``alr_fd_pred8`` is a nine-way selection per
sample with indexes fixed at elaboration.

=================== ===============================================================
Mode                Sample at (x, y)
=================== ===============================================================
Vertical            ``r[9 + x]``
Horizontal          ``r[7 - y]``
Diagonal down left  three-tap at ``10 + x + y``
Diagonal down right three-tap at ``8 + x - y``
Vertical right      ``2x - y`` even and not negative: two-tap at ``8 + x - y/2``.
                    Odd and positive: three-tap at ``8 + x - y/2``. Equal to -1:
                    three-tap at 8. Otherwise three-tap at ``9 - y + 2x``
Horizontal down     ``2y - x`` even and not negative: two-tap at ``7 - y + x/2``.
                    Odd and positive: three-tap at ``8 - y + x/2``. Equal to -1:
                    three-tap at 8. Otherwise three-tap at ``7 + x - 2y``
Vertical left       ``y`` even: two-tap at ``9 + x + y/2``. Odd: three-tap at
                    ``10 + x + y/2``
Horizontal up       ``x + 2y`` above 13: ``r[0]``. Even: two-tap at
                    ``6 - y - x/2``. Odd: three-tap at ``6 - y - x/2``
=================== ===============================================================

The predicted mode follows clause 8.3.2.1. A neighbouring block in an Intra 16x16 macroblock
counts as DC, and the modes of the blocks above macroblock B come with its top-line word.

Cost
----

``alr_fd_satd`` computes the cost ``((sum + 2) >> 2) + lambda_bits`` of one candidate per cycle
in six stages: the residual of the prediction as it leaves the mode selection and the first
Hadamard level of every row, the other two row levels, two column levels, the last column level
with magnitudes, eight sums of eight magnitudes, and the total. ``lambda_bits`` is lambda(QP)
when the mode equals the predicted mode and four times lambda(QP) otherwise. It enters the
total as ``4 * lambda_bits + 2``, so the cost is the total shifted right by two and needs no
stage of its own. The cost fits 20 bits.

Luma record
-----------

The record of a tag is filled when the macroblock opens (position, type, Intra 16x16 mode, QP)
and when each block is decided (the winner's mode in ``modes``, the flag and the remaining
mode). ``modes`` stays 0 for an Intra 16x16 macroblock. ``cbp_luma`` is formed from the
nonzero flags of the commit reports: one bit per block for Intra 8x8, 15 or 0 for Intra 16x16.
The record is written in the cycle after the ``written`` report of its tag, so it always
follows the 32 words of its macroblock.

Budget
------

The loop budget follows from three latencies. Block setup is in cycle S, and candidate i is
predicted one cycle after candidate i - 1.

===== ====== ==================================================================================
Name  Cycles Interval
===== ====== ==================================================================================
a     5      Setup of an Intra 8x8 block to the offer of candidate 0 to ``alr_rec``
c     4      Offer of a candidate to its cost (for a later candidate, the cycle in which it
             would be offered)
r     8      Acceptance of a run by ``alr_rec`` to its commit report (see Reconstruction)
===== ====== ==================================================================================

The round trip of a block runs from its setup to the setup of the next block that reads it,
which happens in the cycle of the commit report. Candidate 0 is offered at S + a. Candidate i
is costed at S + a + i + c, and a restart on it is offered one cycle later. A block with n
candidates is decided at S + a + c + n - 1, and its decision is taken by ``alr_rec`` at
S + a + c + n. A result that is still undecided when it reaches its entry in ``alr_rec``
commits in the cycle after the decision and is reported one cycle later, so candidate 0 is
held up by its decision when n is 3 or 4. Intra 16x16 adds two figures of its own. Its first
quadrant is offered 7 cycles after the setup (the plane parameters take five, and the
quadrants follow one per cycle), and ``alr_rec`` reports quadrant 1, which holds the right
column, 16 cycles after taking quadrant 0 and the other quadrants in the next three cycles.
Every committed block takes 8 cycles of the coefficient writer.

========================================= =========== ===============================================
Case                                      Cycles      Derivation
========================================= =========== ===============================================
Round trip, candidate 0 wins              13 to 15    a + r when n is at most 2, a + c + n + 2
                                                      when n is 3 or 4
Round trip, candidate i wins (i = 1 to 3) 19 to 21    a + i + c + 1 + r
Intra 8x8 in the interlace                26 to 42    two round trips per macroblock
Intra 8x8 alone                           52 to 84    four round trips in series, 84 when the
                                                      fourth candidate wins every block
Intra 16x16 to the next block 0           23          7 + 16, quadrant 1 reported
Intra 16x16 to the next Intra 16x16       24, 32      23 + 1, quadrant 3 reported. A run of Intra
                                                      16x16 macroblocks is bound by the writer at
                                                      4 x 8 = 32 per macroblock
Intra 16x16 and Intra 8x8 alternating     75 to 107   per pair: 23, then four round trips of the
                                                      Intra 8x8 macroblock alone
First macroblock after the loop ran empty 74 to 118   from its transfer into ``alr_fd``: 13 cycles
                                                      to the setup of block 0, four round trips, 9
                                                      cycles for the last eight words, the written
                                                      report and the record, and, once a third
                                                      macroblock is taken, up to 4 cycles while the
                                                      next macroblock's block 0 issues its
                                                      candidates and up to 8 while the writer
                                                      finishes a block of the next macroblock
Last macroblock of a row, slice or frame  26 to 42    interlaced with the first of the next, which
                                                      reads nothing of it, once that one is loaded
Last macroblock of the queue              26 to 66    from the previous record: the round trips of
                                                      blocks 2 and 3, after the later of the commits
                                                      of its block 1 and of block 3 of the
                                                      macroblock before it. Block 1 commits at most
                                                      2 x 4 + 2 x 21 - 2 (a + r) = 24 cycles after
                                                      that block 3
========================================= =========== ===============================================

The last two rows are counted as the throughput report counts every macroblock, from the later
of the previous record and the macroblock's transfer into ``alr_fd`` to its record. The 13
cycles to the first setup are the 8 row reads of the upper half, one per cycle from the cycle
after the transfer, their 4 cycles of latency and the cycle in which ``upper`` is seen. Block 2
of a macroblock reads the right column of block 3 of the macroblock before it, so the last
macroblock of the queue waits for that block whenever the older macroblock's blocks 2 and 3
trail its own blocks 0 and 1. Counted from the setup of its block 0, that wait has no bound
within 96, because block 2 of the macroblock before may itself have waited for the block 3
before it, which can commit up to a round trip after the last macroblock opens. Counted from
the previous record, the wait only covers time that belongs to the macroblock before, and the
row follows from the macroblock's own round trips. The bound on the distance of the two commits
uses a block 0 set up at most 4 cycles after block 1 of the macroblock before commits (one
candidate issue of that macroblock's block 2, which goes first), block 1 set up at most 4
cycles after block 0 commits, and round trips of at least a + r = 13 cycles for the older
blocks 2 and 3. The row assumes that the macroblock is loaded by the time its block 0 could
start. A macroblock loaded later is bound by the row above.

The fourth candidate's round trip after three restarts is 21 cycles, within the 24 that the
loop allows, and a + c + r is 17. A frame that alternates the two types averages 37.5 to 53.5
cycles per macroblock, within the 64 of the specification whichever candidates win. Only the
first macroblock after an empty loop can exceed 96, by up to 22 cycles, and only when later
candidates win nearly every one of its blocks. When two blocks become ready in the same cycle,
the second is set up after the candidate issue of the first, up to four cycles later. A port
cycle taken by another transfer and a top-line commit that waits for ``alr_nbr`` also add to
these figures.

Measured cycles
---------------

The unit test ``loop`` runs each frame alone from a flush, without stalls, and frees a
coefficient slot one cycle after its record. Loop time is counted as in the throughput report
of the top-level tests, between consecutive luma records with the first record of the frame
excluded. Enabled cycles are counted over the same interval. Small frames are dominated by
their first and last macroblocks, and frames two macroblocks wide run unpaired.

================= ==== ============ =========== =========== =============== ===============
Frame             QP   Macroblocks  Loop time   Loop max    ``alr_fd`` on   ``alr_rec`` on
================= ==== ============ =========== =========== =============== ===============
hramp 32x32       12   4            40.0        51          22.7            39.3
vramp 16x48       22   3            43.5        73          38.5            43.5
diagonal 48x32    27   6            38.0        49          31.8            38.0
uniform 32x32     37   4            32.0        32          15.0            32.0
gaussian 32x16    51   2            32.0        32          2.0             32.0
edges 48x48       22   9            35.1        47          29.0            35.1
flat128 32x32     27   4            32.0        32          15.0            32.0
quadrants 64x64   51   16           34.3        47          29.0            34.3
quadrants 64x64   37   16           35.1        47          30.5            35.1
checker 32x32     12   4            32.0        32          15.0            32.0
vramp 32x48       37   6            48.6        51          32.8            48.6
diagonal 50x38    22   12           32.6        48          31.1            32.6
testsrc2 64x48    27   12           33.6        47          31.8            33.6
mandelbrot 64x64  0    16           34.2        47          32.4            34.2
smptebars 80x48   30   15           35.5        47          30.8            35.5
alternate 64x32   37   8            41.4        47          34.9            41.4
alternate 48x48   22   9            41.6        47          35.5            41.6
testsrc2 64x48    12   12           33.5        47          27.1            33.5
edges 48x48       22   9            33.9        47          23.2            33.9
quadrants 64x64   12   16           32.0        32          27.4            32.0
================= ==== ============ =========== =========== =============== ===============

The last three frames are coded as reduced macroblocks from macroblock 5, 4 and 0 on. An Intra
8x8 block takes 16.7 cycles on average from its setup to its commit report and 22 at most. Over
the whole test the candidates won 637, 249, 97 and 33 blocks in rank order, and 407 runs were
restarts on later candidates. A run of the test with a temporary trace of every commit in the
testbench gave shortest round trips for candidate 0 of 13, 14 and 15 cycles with one, three and
four candidates, and of 19, 20 and 21 cycles for candidates 1, 2 and 3, as in the budget. It
reported quadrant 1 of an Intra 16x16 macroblock 23 cycles after its setup when nothing else
was in flight. ``alr_rec`` is enabled in nearly every cycle of the loop time, because a block
is in its pipeline or its coefficient writer throughout. At QP 37 ``alr_fd`` is enabled for
15.0 to 34.9 cycles per macroblock and ``alr_rec`` for 32.0 to 48.6.

The top-level test ``top.perf`` (``make test TESTS=top.perf``) measures the loop in the whole
encoder, where the coefficient slots are released by ``alr_se``. Slot wait is defined in
Verification, Measurements.

The throughput list of Verification has 16 frames 256 pixels wide at each QP. The table gives
their figures by QP, with the macroblock that took the longest loop time.

==== ====== ========== ========== ======================= ============== ===============
QP   Frames Loop avg   Loop max   At                      ``alr_fd`` on  ``alr_rec`` on
==== ====== ========== ========== ======================= ============== ===============
12   16     40.4       94         flat255, macroblock 0   34.2           38.5
22   16     39.6       94         flat255, macroblock 0   33.5           37.9
27   16     39.2       94         flat255, macroblock 0   33.1           37.6
37   16     38.4       95         diagonal, macroblock 16 32.6           37.0
51   16     36.3       106        diagonal, macroblock 16 31.3           34.9
==== ====== ========== ========== ======================= ============== ===============

Over the list the loop averages 38.8 cycles per macroblock against 64, and the frames
alternating the types average 54.1 against 64. One macroblock passes 96: macroblock 16 of
diagonal at QP 51, the first of its row after the loop ran empty, takes 106 cycles. Its setup
after the transfer, four round trips in series (a later candidate wins every block) and its
record after the last commit all fall inside that time, as in the first-macroblock row of
Budget. The maxima above 90 of the other frames are all at
macroblock 0 or 16, the first of a row, after the loop ran empty. At QP 37 ``alr_fd`` is enabled 32.6 cycles per macroblock and ``alr_rec`` 37.0,
within the 44 asked for.

Clock gating
------------

``o_busy`` is high while a block is set up, filtered, issued or costed, a run or decision
waits for the port, an Intra 16x16 macroblock is in progress, or a report, cost or read
arrives. The intake is enabled only in the cycles in which it takes a macroblock, a read
request is taken or read data return, and in the cycle after its ``upper`` or ``loaded`` state
is set. Open macroblocks that only
wait on commits, on a coefficient slot or on a written report, and a load that waits on the
row buffer or on a top-line commit, keep the clock off, and the event that ends the wait turns
it on in its own cycle. Every datapath register loads only with valid operands. The scheduler's tag pipelines
(``ref_slot_r``, ``cand_tag_r``) move only with their valid bits, and no register loads
freely.

Synthesis
---------

``make synth SYN_UNIT=fd`` maps the unit onto ASAP7 and times it at the slow corner with the
533 MHz clock. It gives 166,870 cells and 22,311 square micrometres. The worst setup slack is
169.4 ps, on the path from ``i_coef_slot_free`` through the open condition to ``o_busy``. On the
RTL before ``prev_flag`` and ``rem_mode`` left the luma record (165,864 cells, +139.9 ps) the
reference selection into ``raw_r`` kept 263 ps. The first stage of the cost pipeline,
which takes the prediction straight from the mode selection, keeps 338 ps. The cost pipeline is
still the largest part, with 39,130 cells, followed by the block slots and their candidate
store in ``alr_fd`` itself and the third intake entry. Two choices keep the input
and output ports within the period. The clock enable does not follow the readiness logic. A
setup becomes possible only with a commit, an open, a freed block slot or a finished Intra
16x16 macroblock. A commit is passed straight to the readiness logic and counts in its own
cycle, which its report enables, and the clock stays on for one cycle after each of the other
events (``wake_r``). A block that a commit makes ready but that cannot start in that cycle
waits for a setup of another block, a decision or the end of a candidate issue, each of which
keeps the clock on. The intake's
release is left out of the enable for the same reason, because it only ever comes with a
setup.

Assertions and proof
--------------------

============================== ========================================================================
Assertion                      Checks
============================== ========================================================================
``a_read_after_commit``        A setup takes only a block whose readiness holds (the independent check
                               is ``a_loop_read_after_commit`` in the loop test and the proof)
``a_source_in``                A setup takes only a block whose source rows and top line are stored
``a_lowest_cost``              A decision names the candidate with the lowest cost, the earliest on a
                               tie, among all candidates of the block, and that candidate is the last
                               run sent for the block
``a_run_cheapest``             A run is candidate 0 or a candidate cheaper than every earlier one of
                               its block
``a_restart_at_once``          A cost that makes its candidate the cheapest so far loads the restart in
                               its own cycle whenever the port is free
``a_decide_bound_0``, ``_1``   A block holds its slot for at most 24 cycles in which the port is free
``a_start_bound``              The next block of the oldest open macroblock is set up within 42 cycles
                               in which the port is free of having every block it reads committed
``a_issue_free``               References never arrive while another block's candidates are issued
``a_refs_expected``            The reference filter stays in step with the setups
``a_cost_expected``            No cost arrives without an issued candidate
``a_count_range``              An Intra 8x8 block has one to four candidates
``a_release_order``            Macroblocks leave the intake in order
``a_top_order``                A block 3 commits only after the previous macroblock's block 3
``a_blk_stable``               A stalled transfer keeps its data
``a_load_free``                A transfer is loaded only when the register is free
``a_quad_load``                A quadrant transfer carries the prediction of that quadrant
``a_fresh_pred``               A first candidate sent straight from the predictor is that candidate
``a_reduced_record``           A reduced macroblock is recorded as Intra 16x16 DC with no nonzero
                               block
``a_rb_stable``                A stalled row buffer request keeps its address
``a_nbr_stable``               A stalled top-line request keeps its address
``a_rb_returns``               No row buffer data arrives without a request
``a_nbr_returns``              No top-line data arrives without a request
``a_plane_refs``               16x16 plane prediction has A, B and D
``a_valid_known``              The valid bits of every datapath pipeline are known after reset
``a_slot_kept``                The slot of an open macroblock stays free until its written report
``a_record_slot_free``         The luma record goes into a free slot
============================== ========================================================================

The SymbiYosys job ``dv/formal/fd/fd_sched.sby`` checks ``alr_fd_sched`` with the datapath
reduced to its latencies (references three cycles after a setup, Intra 16x16 parameters five,
a cost six cycles after its candidate). The intake is modelled by its entry ring, taking one
macroblock at a time and setting its ``upper`` and ``loaded`` states at free later cycles (in a
frame one or two macroblocks wide only after the macroblocks above have committed), costs are 3
bits wide so that ties and restarts are common, and ``alr_rec`` is a free environment that
commits decided blocks, a macroblock's blocks in order (an Intra 16x16 macroblock in the order
1, 3, 0, 2), and reports a macroblock written only after all four of its blocks have committed.
The port, the coefficient slots, the written reports and the source of the macroblock being
loaded may each keep the scheduler waiting for at most two cycles in a row, and so may the
commits while a decided block is next in the commit order of its macroblock. The checker keeps
its own record of opens, setups, commits, costs and runs.

The safety and restart tasks are proved by k-induction, so they hold on every trace and not
only up to a depth. Beside the properties, the harness asserts the relations that every
reachable state keeps (``FV_INDUCT``): the open macroblocks, their tags and entries and the
commit scoreboard of the scheduler against the checker's record, the progress of every tag in
the order of its type, the intake ring and its counters, each block slot with its candidates in
flight, its costs and the age of its block, the spacing of setups that ``gap_r`` counts down,
and the quadrants of an Intra 16x16 macroblock. With these relations, induction of depth 3
closes. The bound tasks are bounded model checks in ``make formal``. With the same relations,
their properties also pass the induction step of depth 44, which is longer than any of the waits
they bound (``yosys-smtbmc -i -t 44`` on the model of each task passed in 187, 184 and 175 seconds at a load of 4 to 8). The bound tasks
cover the first 52 steps and the safety tasks prove the relations, so together these runs prove
the three bounds on every trace. The job ``dv/formal/fd/open/fd_sched_bound_induct.sby`` holds
the same proofs with their own base case of depth 44, which took more than 6 minutes for the
first 32 steps alone on the loaded machine, so it is not part of ``make formal`` and was not run
to the end. Induction of depth 20 fails, because no relation ties the wait of a ready block to
the state of the slots it waits for.

=================== ================ ==================================================================
Task                Method           Property
=================== ================ ==================================================================
``safety``          k-induction, 3   Every setup reads only committed blocks, with the table above, and
                                     only the source states its block needs. Every decision names the
                                     candidate with the lowest cost of the block, the earliest on a
                                     tie, after every cost came in, and that candidate is the last run
                                     sent for the block
``safety_one_wide`` k-induction, 3   The same in a frame one macroblock wide, where the source of a
                                     macroblock arrives only after the previous one has committed and
                                     A is never available
``safety_two_wide`` k-induction, 3   The same in a frame two macroblocks wide
``restart``         k-induction, 3   Every run is candidate 0 or a costed candidate cheaper than every
                                     earlier one of its block, and a cost that makes its candidate
                                     the cheapest so far loads the restart in its own cycle whenever
                                     the port is free
``bound_any``       BMC, depth 52    A block is decided within 36 cycles of its setup, the next block
                                     of the oldest open macroblock is set up within 42 cycles of
                                     having every block it reads committed and its source stored, and
                                     an Intra 16x16 macroblock loads its last quadrant within 20
                                     cycles of its setup
``bound_one_wide``  BMC, depth 52    The same bounds in a frame one macroblock wide
``bound_two_wide``  BMC, depth 52    The same bounds in a frame two macroblocks wide
=================== ================ ==================================================================

Completion bound
~~~~~~~~~~~~~~~~

The job ``dv/formal/fd/fd_sched_age.sby`` proves that every macroblock the scheduler opens has
all four blocks committed within 770 cycles of its open, in any row layout and in frames one and
two macroblocks wide. The checker counts the age of every open tag and computes for it an upper
bound on the cycles it still needs, from the state of its blocks and the bounds of the bound
tasks. An Intra 8x8 block not yet set up needs at most 43 + 37 + 5 cycles (the wait for its
setup, its decision and its commit), a block in a slot 37 + 5 less its age, a decided block 5
less the cycles it has been due, an Intra 16x16 macroblock 21 cycles for its quadrants and 5 for
each commit, and a source still being loaded 3. The oldest open macroblock also waits for every
older macroblock that is not complete, and the newer open one for the oldest and all its own
blocks. The task asserts that age plus this bound never exceeds 770, which holds
in one step, so induction of depth 1 proves it. 770 is the largest value the bound can take when
a macroblock opens (two older macroblocks with a block in a slot, and two full macroblocks of
343 cycles), not a measured figure.

The proof rests on three things that it takes as given. The bounds of ``bound_any``,
``bound_one_wide`` and ``bound_two_wide`` (36, 42 and 20 cycles) are assumed, which is sound
because they hold on every trace (see above), although ``make formal`` itself checks them only
to depth 52. The relations of ``FV_INDUCT`` are assumed, which is sound because the safety tasks prove them in the
same environment for the same frame widths and the age job only narrows that environment. Its own
environment adds that ``alr_rec`` commits every block within 4 cycles of the block becoming next
in its macroblock's commit order. The tighter figure of 4 x (42 + 36 + 3) = 324 cycles, counted
from the time a macroblock is the oldest open one with its source stored, is argued from the
bounds and not proved. Each width has one task per tag, because the four tags in one task took 7
minutes, against one to two minutes for each tag alone. The ``reach`` task shows that the assumptions leave room for an Intra 16x16 macroblock to
complete and for an Intra 8x8 macroblock to commit two blocks. The loop test checks the same
property as ``a_loop_mb_bound`` (see Verification).

Harness faults found
~~~~~~~~~~~~~~~~~~~~

Writing the invariants showed three faults of the earlier harness, none of them in the RTL. The
commit wait counted any decided block, so while quadrant 0 of an Intra 16x16 macroblock was
decided and quadrant 1 was not, two cycles without a free port forced a commit that the order
forbade, and the bounded checks dropped every such trace. The start bound followed the oldest
open macroblock's next block with a counter that missed blocks set up while that macroblock was
the newer one, so after the older one closed it watched a block already set up. The written
report needed only block 3, which an Intra 16x16 macroblock commits second, so a tag could be
reopened with quadrants 0 and 2 still outstanding. The commit wait now counts only a block that
is next in its commit order, the next block is taken from the checker's record of setups, and
the written report needs all four commits.

Run times
~~~~~~~~~

The figures below were taken with ``sby`` under ``nice``, each task alone in its own run with at
most one other solver beside it, on the shared machine at the load given (8 cores). The earlier
form of the job, with ``safety`` and ``restart`` as bounded checks, is given for comparison.
``make formal`` itself was not run. It runs the tasks of a job side by side and stops a job after
the 20 minutes of ``dv/bin/run_formal``.

================================== =============== ========== ======== ===========
Job and task                       Method          Seconds    Load     Result
================================== =============== ========== ======== ===========
earlier ``fd_sched`` ``safety``    BMC, depth 32   252        1 to 22  pass
earlier ``fd_sched`` ``restart``   BMC, depth 30   39         7 to 10  pass
earlier ``fd_sched`` bound tasks   BMC, depth 52   58 to 111  1 to 21  pass
``fd_sched`` ``safety``            k-induction, 3  23         15 to 17 pass
``fd_sched`` ``safety_one_wide``   k-induction, 3  11         19       pass
``fd_sched`` ``safety_two_wide``   k-induction, 3  10         19       pass
``fd_sched`` ``restart``           k-induction, 3  21         15 to 17 pass
``fd_sched`` ``bound_any``         BMC, depth 52   195        17       pass
``fd_sched`` ``bound_one_wide``    BMC, depth 52   187        17       pass
``fd_sched`` ``bound_two_wide``    BMC, depth 52   93         17       pass
``fd_sched_age``, each of 12 tasks k-induction, 1  54 to 107  19       pass
``fd_sched_age`` ``reach``         cover, depth 30 216        11 to 13 every cover
``fd_sched_cover``                 cover, depth 40 14         13       every cover
bound tasks, induction step only   k-induction, 44 175 to 187 4 to 8   pass
================================== =============== ========== ======== ===========

The whole of ``fd_sched`` took 298 seconds and the 12 proof tasks of ``fd_sched_age`` 457
seconds with ``sby -j 2`` at a load of about 12. After the last change of the harness, with one
task at a time at a load of 11 to 13, ``fd_sched`` took 249 seconds, ``fd_sched_age`` 847 and
``fd_sched_cover`` 6, and every task passed. Side by side, as ``make formal`` runs them, each
job should take about as long as its longest task, which was not measured.

``fd_sched_cover.sby`` reaches a fourth candidate winning, a tie won by the earlier candidate,
block 0 of a second macroblock reading its left neighbour, the interlace (block 0 of a macroblock
while the one before it is unfinished), the same for a macroblock without a left neighbour, and
the last quadrant of an Intra 16x16 macroblock, all within 17 steps, so the depth of the bound
tasks goes well past each of these cases.

Verification
------------

The unit test ``loop`` (``make test TESTS=loop``) runs ``alr_fd`` and ``alr_rec`` together
against the reference model. Its ``prepare`` script generates the content of
``dv/unit/loop/cases.txt``, runs the model on every case and converts the macroblock and
coefficient traces and the padded reconstruction into one vector file. The testbench models
the row buffer, ``alr_nbr`` with its commit scoreboard and the coefficient buffer. It checks
every coefficient word, every field of every luma record (``modes`` included), every sample of
the reconstruction rows against the model's reconstruction, every top-line commit against the
model's bottom line and syntax, the cost of every candidate against the model's fine-decision
cost, the number of row releases, and that no top-line read finds its column already
overwritten. The coefficient buffer model also requires every luma sample of a macroblock to
be written exactly once, into a free slot, before the record. Both units run behind their clock
gates.

The cases cover ramps, noise, edges, flat fields, vertical ramps and gradients, ffmpeg's
testsrc2, mandelbrot and smptebars, a checkerboard of flat and textured macroblocks whose types
alternate (generated by the ``prepare`` script), frames 16, 32, 48, 64 and 80 pixels wide, a
size that is not a multiple of 16, slices of one to nine macroblocks (a slice of five in a
frame three macroblocks wide puts slice edges between the macroblocks of a pair), and QP 0,
12, 22, 27, 30, 37 and 51. Eleven of the 17 frames end with an Intra 8x8 macroblock, which has no
partner. quadrants 64x64 at QP 51 contains blocks won by the fourth candidate right after a block
that the fourth candidate also won. The test fails unless every candidate position wins some
block. After the timing pass every frame runs again as one stream, with random stalls on every
port and random slot release, random initial state, a flush and a reset. Each of the two
aborts waits until the run of a later candidate has been loaded, so it falls while that run
is in ``alr_rec``, and the frames after it must still match the model.

The testbench adds its own concurrent checks: ``a_loop_read_after_commit`` compares every setup
with the commit reports it has seen, ``a_loop_progress`` requires every macroblock to write its
last coefficient word within 400 cycles of opening when nothing stalls (128 at most in the last
run), ``a_loop_mb_bound`` requires every macroblock that the scheduler opens to have all four
commit reports within the 770 cycles of the completion bound when nothing stalls (124 at most
in the default variant and 171 in ``schedule``), and ``a_decided_in_time`` requires that
``alr_rec`` never holds an undecided block in its output stage. The test also prints every
block committed without a run of candidate 0, with its costs and runs. In ``schedule`` there
are two, block 0 of macroblock 1 of ``smptebars_96x32_q22_w3_interlace`` in the timing pass and
in the stream, with costs 12, 3 and 12. Candidate 0 was predicted while ``alr_rec`` held its
input for the Intra 16x16 macroblock that ends the frame chained before it, the older block's
restart took the port when it came free, and candidate 1 replaced candidate 0 in the next
cycle. The last run checked 527 macroblocks with their reconstruction and 3,603 candidate costs
without a mismatch.
