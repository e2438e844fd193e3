Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported only faults they could show. A second
reading of the plan and the requirements added cases 11 to 16, and case 17 came from the loop
measurements. Cases 18 to 22 came from a review of the revised loop, duty and measurement plan,
in which the loop returned to probability-based reconstruction. The table keeps each failing case, its severity, the fix (or the reason for none) and
the test or run that covers it. A row whose test does not exist yet is also in the known-issues list
of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The top-line window keeps columns x and x + 1 only. Macroblock 5 of a row commits and
       overwrites column 5, and macroblock 6 then reads p[-1, -1] from column 5 and gets the
       current row's pixel. Decisions would depend on timing.
     - high
     - Every client keeps the last luma byte and the last Cb,Cr pair of column x in corner
       registers when its window advances. ``alr_nbr`` asserts that no column is read after the
       macroblock below it has committed.
     - Vertical ramps and gradients in the alr_cd, loop and alr_chroma unit tests, compared with
       the reference model. The read-after-overwrite assertion in every test that includes
       ``alr_nbr``.
   * - 2
     - In a frame one or two macroblocks wide, block k.0 needs (k-1).2 and (k-1).3, which a
       fixed interlace order schedules after it, so the loop deadlocks.
     - high
     - The loop issues the nominal next block only when it is ready, otherwise the older
       macroblock's next block, which never depends on the newer one.
     - Frames 16 and 32 pixels wide in the unit tests. The scheduler proof comes with the
       interlaced schedule.
   * - 3
     - The last macroblock of a frame is Intra 8x8 and its blocks 2 and 3 wait for a partner
       macroblock that never comes, so the frame never completes.
     - high
     - A macroblock with no partner issues its blocks unpaired.
     - A single job ending in an Intra 8x8 macroblock, in the top-level tests.
   * - 4
     - Noise at QP 12 to 27 needs 1,500 to 3,400 bins per macroblock, far above 64 cycles at
       4 bins per cycle, so the 64 and 96 cycle figures fail if entropy time counts.
     - high
     - The 64 and 96 figures are measured on the pixel pipeline without the cycles spent waiting
       for a free coefficient slot. The end-to-end figure and bins per macroblock are printed
       beside them, and entropy-bound frames are named.
     - The throughput report of the top-level tests.
   * - 5
     - An Intra 8x8 macroblock after an Intra 16x16 one has no partner for blocks 0 and 1, so
       a checkerboard of the two types averages 76 cycles.
     - high
     - Any mix stays at or below 96 cycles and an alternating frame averages at most 64. An
       Intra 16x16 macroblock commits its right column first.
     - Throughput tests on alternating types and on the fourth candidate winning every block.
   * - 6
     - With three coefficient slots every loop interval includes the entropy time of an older
       macroblock, and a textured macroblock at QP 22 pushes the loop over 96 cycles.
     - high
     - Six slots, four for the interlace and the reader and two for bursts.
     - Loop time with slot-wait cycles reported on textured QP 22 content.
   * - 7
     - Stage 2 of the four-bin coder chains three full units and one LPS unit in one cycle,
       estimated at 2.2 to 3.6 ns against 1.876 ns, and stage 1's choice of 3 or 4 bins is a
       second loop.
     - high
     - One narrow carry-propagate add per full unit with the rest precomputed in stage 1. Both
       loops are synthesized and timed at the slow corner before the rest of the coder.
     - Synthesis of the four-bin range coder (``alr_cabac_hpc``) at the slow corner with both
       loops timed, the ``cabac_hpc.qp22`` test and the proofs ``cabac_hpc_contexts``,
       ``cabac_hpc_update`` and ``cabac_hpc_range``.
   * - 8
     - With a cap lag of one macroblock, QP(n) waits for the bits of macroblock n - 1, whose
       blocks 2 and 3 are issued after n.0 and n.1, which need QP(n), so the loop deadlocks.
     - medium
     - The lag exceeds the number of macroblocks between ``alr_rc`` and the coder's count, and
       an assertion checks that ``alr_rc`` never waits in steady state.
     - The lag is 16 macroblocks (encoding rules, Byte cap). Every top-level case checks the
       steady-state rule from ``cap_wait`` in ``alr_rc`` and the coder's output handshake, and
       ``top.cap`` runs capped frames with it on. The rate-control unit test (``rc.cap``)
       checks it against its own count source.
   * - 9
     - A 16x16 job with a 16-byte cap cannot hold its SPS and PPS, and an 8K job with one
       macroblock per slice needs more header bytes than a 1 MB cap.
     - medium
     - A push whose cap is below the floor for its size and slice count is refused.
     - Push tests at the floor and one below it in the ``regs`` unit test (18 sizes and slice
       counts), in ``top.basic`` (job ``byte_cap``) and in ``top.cap``, with capped frames
       checked against their cap.
   * - 10
     - A frame 8 macroblocks wide returns a row-buffer bank only after a whole row, so with
       300 cycles of latency fetch takes about 115 cycles per macroblock.
     - medium
     - The row buffer is a ring of macroblock-row slots sized from the job's width and returned
       one row at a time. Widths below 256 pixels stay bound by burst length, and the report
       says so.
     - The narrow-frame throughput test of alr_fetch with READ_OUTSTANDING 2 and 8.
   * - 11
     - A change of frame width lets ``alr_fetch`` lay out slots for the new width over rows of
       the previous frame that are still being read, so the previous frame is encoded from the
       next frame's pixels.
     - high
     - Before writing the first row of a frame whose padded width differs from the previous
       frame's, ``alr_fetch`` waits until every slot has been released.
     - The width-change test of alr_fetch (a wide frame followed by a narrow one with slow
       readers).
   * - 12
     - The hard cap counts the coder's bits but not the emulation prevention bytes, which can
       grow the reduced macroblocks by half, so a frame at its floor can exceed the cap.
     - medium
     - The cap count includes inserted bytes at a defined macroblock boundary, and the reserve
       and floor allow 3/2 of the remaining raw bytes.
     - ``top.cap`` (the ``corner`` frame, whose reduced macroblocks leave ``00 00 03``
       groups) and ``model_ffmpeg.cap``, which recounts every count from the stream.
   * - 13
     - Without I_PCM or a size limit, a macroblock of noise at QP 0 exceeds the High profile
       limit of 3,200 bits, which a hardware decoder may rely on.
     - medium
     - A macroblock whose coding passes 3,200 bits, or whose final bits pass 16,000, is coded
       again as I_PCM of its reconstruction, so the picture and the decisions do not change.
       A bound on levels in the quantizer was measured first and not adopted, because it lost
       2.8 dB against the exhaustive search at QP 12 and could not be proved on the coder's
       per-bin bounds. ``alr_se`` may send a macroblock of weight ``2 R + B`` up to 1,600
       without waiting for its verdict, which ``make bound`` proves safe, unless it ends while
       the coder holds an outstanding run of 8,192 bits or more (see case 20).
     - ``model_ffmpeg.pcm`` (noise at QP 0 to 22, I_PCM first, in the middle and last in a
       slice, every macroblock converted, decoded by ffmpeg and recounted by a second coder),
       ``model_ffmpeg.cap_limit`` (capped noise at QP 0 to 18) and ``model_ffmpeg.bound``.
   * - 14
     - The loop budgets allow 48 and 56 enabled cycles per macroblock, which is 75% to 87.5%
       clock-enable duty where 70% is required at QP 37.
     - medium
     - ``alr_fd`` and ``alr_rec`` are budgeted at most 44 enabled cycles per macroblock at
       QP 37, and their parallelism is sized from that figure.
     - The enable-duty report of the top-level tests, once clock gating is measured.
   * - 15
     - A bus error could end only the frame it hit or every frame, and a driver written for one
       reading hangs or encodes twice on hardware built for the other.
     - medium
     - A bus error aborts. Every started frame reports the error, every queued job reports
       cancelled, and every accepted job gets exactly one report.
     - The abort and bus-error tests of alr_regs, and of the top level.
   * - 16
     - Reports had no retention rule, so a host that pushes before reading a report could lose
       it.
     - medium
     - A queue entry stays allocated until the host acknowledges its report, so four report
       slots suffice and a push never loses a report.
     - The report retention test of alr_regs.
   * - 17
     - Restarting reconstruction only once a later candidate's cost is known cost about 30
       cycles per round trip at the first latencies, so an unpaired Intra 8x8 macroblock whose
       fourth candidate wins every block could not meet 96 cycles.
     - high
     - Reconstruction is probability based, as in the 4320p60 H.264/AVC intra-frame encoder
       chip paper, Section II. Candidate 0 enters ``alr_rec`` as soon as it is predicted, and a
       later candidate only when its cost is strictly lower than every earlier one, as a
       restart in the cycle after that cost. The latencies were cut instead (case 18). An
       earlier build that reconstructed every candidate and kept the winner was withdrawn.
     - ``loop.schedule`` (every run checked against the model's costs), the ``fd_sched``
       proofs (``restart`` task) and ``top.perf``.
   * - 18
     - At the latencies of the first restarting loop (candidate i predicted at S + 5 + i, its
       cost 7 cycles later, 16 cycles from entry into ``alr_rec`` to the commit report) the
       fourth candidate's round trip after three restarts is 32 cycles, so an Intra 8x8
       macroblock between two Intra 16x16 ones takes about 128 cycles.
     - high
     - The fine decision manual states a = 5, c = 4 and r = 8, so a + c + r = 17 and the
       fourth candidate's round trip is 21 cycles, and derives every row of the loop budget
       from them, the Intra 16x16 path to its right column (23 cycles) included.
     - ``loop.schedule`` measures each budget row; ``top.targets`` enforces 96 and 64 over the
       throughput list.
   * - 19
     - If the scheduler treated (k-1).3 as a dependency of k.0, every Intra 8x8 macroblock would
       run its four round trips in series. Block 0 of an Intra 8x8 macroblock reads only the
       right column of (k-1).1.
     - medium
     - Readiness is kept per 8x8 block with the exact neighbours of each block and type.
     - ``loop.schedule`` checks on four Intra 8x8 frames that k.0 enters ``alr_rec`` before
       (k-1).3 commits.
   * - 20
     - A withdrawn macroblock whose outstanding run and first bytes had already left stage 3
       would leave its partial bytes in the stream, followed by the same run again and the
       I_PCM macroblock. A macroblock that ``alr_se`` sent on without waiting could also be
       aborted when a long run became final inside it, dropping the next macroblock.
     - high
     - Every output byte since a macroblock's start is held until its verdict, in a hold sized
       for ``MB_FINAL_LIMIT`` (3,200 bits plus the ``MB_RUN_SAFE`` run of 12,800 bits).
       ``alr_se`` waits for the verdict of every macroblock that ends while the coder holds a
       run of 8,192 bits or more, so a macroblock sent on without its verdict is never aborted.
     - Slices 8 and 9 of the coder unit test (``cabac.stall``, ``cabac.stream``,
       ``cabac.slow``), bit exact against the unit's C coder. No top-level case builds such a
       run, because pixel content cannot steer the bins (entropy coding manual).
   * - 21
     - A flop-weighted duty falls whenever rarely loaded flops get a gate of their own, so a
       coder clocked in every cycle could score about 57%.
     - high
     - Duty and enabled cycles count the cycles in which any gate of the unit is on.
       Flop-weighted figures per gate are for information only.
     - ``top.perf`` prints the unit figures, ``top.targets`` checks them.
   * - 22
     - A content list of every pattern the tests use would take in frames 64 pixels or one
       macroblock wide, which are bound by the read port or the dependency chain, and would
       grow with every new test.
     - medium
     - The verification manual names the throughput list before figures are taken: 16
       contents at 256x32, each at QP 12, 22, 27, 37 and 51. Narrow frames stay in the
       correctness tests and print their figures named by their bound.
     - ``top.perf`` and ``top.targets`` over that list.
