Coarse decision
===============

``alr_cd`` ranks the luma prediction modes of each macroblock on source pixels, as the
Coarse decision section of the encoding rules specifies. For each row token it loads the
macroblocks of the row from left to right, computes the SAD of the 4 Intra 16x16 modes and of
the 9 Intra 8x8 modes of each 8x8 block, chooses the block size, ranks up to four candidates
per block and sums the activity. It sends one ``cd_mb_t`` per macroblock to ``alr_rc``. The
split follows the coarse-to-fine mode decision of the 4320p60 H.264/AVC intra-frame encoder
chip paper (section II), in which only the upper boundary comes from the reconstruction.

The datapath handles one row of one 8x8 block per cycle, and a macroblock takes 32 cycles
whatever its content. Loading and reference preparation of the next macroblock overlap the
current one. The unit runs on its own gated clock, enabled by ``o_busy``.

============================ ================================================================
Module                       Contents
============================ ================================================================
``alr_cd_load``              Row tokens, macroblock position and availability, row buffer and
                             top-line reads, the two source halves, block sums, row release
``alr_cd_mbprep``            Intra 16x16 DC and plane parameters of each macroblock
``alr_cd_blkprep``           Reference samples of each 8x8 block, filtering, two reference sets
``alr_cd_engine``            Row issue, predictions, absolute differences and accumulators
``alr_cd_rank``              Ranking of the 9 Intra 8x8 modes of a block
``alr_cd_decide``            Block-size choice, best Intra 16x16 mode, output register
``alr_cd_pkg``               Internal types, the 8x8 tap table and the lambda table
============================ ================================================================

Ports
-----

======================= ==== ===============================================================
Port                    Dir  Description
======================= ==== ===============================================================
``i_jobs``              in   Job parameters. ``width_mbs``, ``slice_mbs`` and ``qp`` of the
                             job named by the token are used.
``i_row_valid``,        in   Row token from ``alr_fetch``
``i_row_token``
``o_row_ready``         out  The token is taken in this cycle
``o_rb_valid``,         out  Row buffer read of one luma line of one macroblock
``o_rb_addr``
``i_rb_ready``          in   The read is accepted in this cycle
``i_rb_data_valid``,    in   Read data, in request order
``i_rb_data``
``o_row_release``       out  One-cycle pulse when the last line of a row has arrived
``o_nbr_valid``,        out  Top-line read (``nbr_rd_req_t``)
``o_nbr_req``
``i_nbr_ready``         in   The read is accepted in this cycle
``i_nbr_data_valid``,   in   Top-line word, in request order
``i_nbr_data``
``o_mb_valid``,         out  Coarse decision of one macroblock
``o_mb``
``i_mb_ready``          in   ``alr_rc`` takes it in this cycle
``i_flush``             in   Drop all work and return to idle
``o_idle``              out  No macroblock, row or read held
``o_busy``              out  Clock enable, high in a cycle in which a register of the unit
                             changes (see Clock gating)
======================= ==== ===============================================================

The unit does not depend on the read latencies of ``alr_fetch`` and ``alr_nbr``. It takes any
read data that arrives while a load is active, in the order of its requests.

Macroblock position
-------------------

``alr_cd_load`` holds one row token at a time and walks its columns. The macroblock address
and the position in the slice are counters that restart when a token with ``mb_y`` 0 reaches
column 0, and no multiplication or division is needed. With ``S`` the slice size, ``W`` the
width in macroblocks and ``p`` the position in the slice, the fields of ``mb_pos_t`` are:

==================== ==========================================================
Field                Value
==================== ==========================================================
``first_in_slice``   ``p == 0``
``last_in_slice``    ``p == S - 1``, or the last macroblock of the frame
``last_in_row``      ``mb_x == W - 1``
``last_in_frame``    last in row of the token with ``last_row``
``avail_a``          ``mb_x > 0`` and ``p >= 1``
``avail_b``          ``p >= W``
``avail_c``          ``mb_x < W - 1`` and ``p >= W - 1``
``avail_d``          ``mb_x > 0`` and ``p >= W + 1``
==================== ==========================================================

``p`` is reset to 0 after the last macroblock of a slice. A neighbour lies in the slice
when its address is at least ``mb_addr - p``, which gives the comparisons above.

Loading
-------

The unit keeps two source halves. Each holds the 16 luma lines of one macroblock, its left
column, the top-line words of columns ``x`` and ``x + 1``, the corner sample and the four block
sums. A macroblock is loaded into the free half while the engine works on the other one.

A load starts with one cycle that fixes the position and copies three things from the other
half, which still holds the previous macroblock: its right source column becomes the left
column, its word of column ``x + 1`` becomes the top word, and byte 15 of its top word becomes
the corner sample p[-1, -1]. The top word of column ``x`` is therefore read only at column 0,
and the other macroblocks read one word, for column ``x + 1``, when ``avail_c`` is set. The
corner comes from the register copy of column ``x`` and is not read from the top line again,
because column ``x`` may be overwritten as soon as macroblock ``x`` of the current row commits.

Then the 16 row buffer reads are issued on consecutive cycles. A top-line read carries
``need_addr = mb_addr - W`` for column ``x`` or ``mb_addr - W + 1`` for column ``x + 1`` and waits
in ``alr_nbr`` until that macroblock has committed. The load ends when all 16 lines and the
requested top words have arrived. Two 8-sample sums per line feed the four block sums, one
cycle behind the data. When the load of the last macroblock of a row ends, ``o_row_release``
pulses. Rows are therefore released in order, once each.

Samples that are not available are not read. Whatever the half holds in their place is masked
by the availability of the modes that would use it.

Reference preparation
---------------------

``alr_cd_blkprep`` prepares the references of one 8x8 block per start. The samples come from
the half as follows.

===== ========================= ======================= ==================== ==================
Block Top p[0..7, -1]           Top right p[8..15, -1]  Corner p[-1, -1]     Left p[-1, 0..7]
===== ========================= ======================= ==================== ==================
0     top word 0..7 (B)         top word 8..15 (B)      corner sample (D)    left column 0..7 (A)
1     top word 8..15 (B)        next word 0..7 (C)      top word 7 (B)       source column 7
2     source line 7, 0..7       source line 7, 8..15    left column 7 (A)    left column 8..15 (A)
3     source line 7, 8..15      never                   source line 7, 7     source column 7,
                                                                             lines 8..15
===== ========================= ======================= ==================== ==================

The letter is the neighbour whose availability applies. The first stage substitutes a missing
top right with p[7, -1], filters as the standard prescribes for Intra 8x8 and forms a 25-sample
edge: p'[-1, 7] down to p'[-1, 0], then p'[-1, -1], then p'[0..15, -1]. The second stage forms
the two-tap averages of neighbouring edge samples (24) and the three-tap filter of each edge
sample (25, the ends repeating the last sample), and writes them with the edge and the mode
mask into a reference set. The third stage adds the DC value. Each 8x8 prediction sample is
then one of these 74 values, selected by a constant table per mode and position
(``i8_tap``), and the engine needs only a multiplexer per sample.

There are two reference sets, used by even and odd blocks. A set is reserved when its
preparation starts and freed when the engine has used the last row of its block. The
preparation of block ``b + 1`` overlaps the rows of block ``b``.

``alr_cd_mbprep`` computes the Intra 16x16 parameters of each loaded macroblock in a
seven-stage pipeline: the DC value, the plane gradients ``b`` and ``c`` of the standard, the
plane value of the first row of each 8x8 block, and ``b * i`` for ``i`` from 0 to 7. A plane
sample is then one addition, a shift and a clip. The results are kept per half.

Row engine
----------

``alr_cd_engine`` issues one row of one 8x8 block per cycle: block 0 rows 0 to 7, then blocks
1, 2 and 3. A macroblock starts when its half is loaded and prepared, the set of block 0 is
full, and fewer than two macroblocks are in flight between the engine and the output register.

===== ======================================================================================
Stage Work
===== ======================================================================================
I     Row issue, plane value of the row start (one addition per row)
P     8 plane samples, the source row, the Intra 16x16 vertical, horizontal and DC
      references, the block mean ``(sum + 32) >> 6``
A     72 Intra 8x8 and 32 Intra 16x16 predictions, 112 absolute differences (8 samples by 9
      + 4 modes and the activity), sums of pairs
T     14 row sums
C     9 block SADs, 4 macroblock SADs and the activity accumulate
===== ======================================================================================

The half is freed when the last row leaves stage P, and a reference set when its last row
leaves stage A. One cycle after the last row of a block leaves stage C its 9 SADs and its mode
mask go to ``alr_cd_rank``, and after the last row of the macroblock the 4 Intra 16x16 SADs and
the activity go to ``alr_cd_decide``.

Ranking and decision
--------------------

``alr_cd_rank`` compares each pair of the 9 SADs once (36 comparators) in its first stage. In
the second stage the rank of a mode is the number of available modes with a lower SAD, or with
an equal SAD and a lower mode number. The modes of rank 0 to 3 become the candidates, the count
is the number of available modes capped at 4, unused entries are 15, and the SAD of rank 0 is
the block minimum.

``alr_cd_decide`` assembles the four blocks of a macroblock. The sum of the block minima starts
from ``32 * lambda(QPJ)``, looked up from the job's ``qp`` when the macroblock starts, and is
17 bits wide. From the assembled SADs it picks the best available Intra 16x16 mode with two
comparators on the pairs (DC, vertical) and (horizontal, plane) and a third on their winners.
An unavailable mode costs more than any SAD, and the first mode of each comparison wins a tie,
which gives the tie order of the encoding rules. When the macroblock moves to the hold register
the sum is tripled by one 18-bit addition of the sum and the sum shifted left by one. The output
register then sets ``i16`` when twice the best Intra 16x16 SAD is at most that value, which is
the rule ``2 * best16 <= 3 * sum8 + 96 * lambda(QPJ)``. No multiplier is needed. The mode
comparators and the tripling work side by side in the cycle that loads the hold register, and
the final comparison in the cycle that loads the output register. The candidates and the
Intra 16x16 mode are sent whatever the block size.

The assembly register, a hold register and the output register each take one macroblock.
Because the engine starts a macroblock only while fewer than two are between its start and the
output register, the assembly register always empties before the next macroblock's first block
is ranked.

Storage
-------

================================ =========== ===================================================
Array                            Bits        Notes
================================ =========== ===================================================
Source halves                    2 x 2,048   16 lines of 128 bits
Left, top, next, corner          2 x 392
Block sums                       2 x 56
Intra 16x16 parameters           2 x 236
Reference sets                   2 x 609
Engine stage registers           about 1,200
================================ =========== ===================================================

No array exceeds 4,096 bits, and all of them are flops.

Timing
------

The unit alone was taken through synthesis, floorplan and global placement with the OpenROAD
flow for ASAP7 at the slow corner, with a clock of 1.876 ns and 20% of the period as input and
output delay. Clock tree synthesis and routing were not run.

=============================== ==============================================================
Result                          Value
=============================== ==============================================================
Cells after synthesis           81,340, of which about 9,300 flops
Area after synthesis            10,483 µm²
Worst setup slack after         +289 ps (minimum period 1.59 ns)
placement and repair
Critical path                   Stage A, from the row index through the 8x8 prediction
                                multiplexer, the absolute difference and the pair sum
=============================== ==============================================================

Throughput
----------

With no stall on any port, the unit emits one macroblock every 32 cycles in steady state,
whatever its content. The load of the next macroblock starts when the engine frees a half,
and takes 16 request cycles plus the read latency. At the row buffer latency of 4 cycles it
ends early enough that the engine does not wait. Every further cycle of latency adds one cycle to
the longest interval, which was 36 cycles (33.9 on average) when the testbench ran with
``+rb_latency=8``. The unit also waits when a top-line read waits for its commit, which
happens in frames one or two macroblocks wide or when the loop lags by more than a row.

Clock gating
------------

``o_busy`` is high only in cycles in which some register of the unit changes. It is the OR of
the terms below, and it is low while the unit only waits: for a row token it cannot yet take,
for a row buffer or top-line grant, for read data, for a top-line read that ``alr_nbr`` holds
until its commit, and for ``alr_rc`` to take a macroblock.

=================== ============================================================================
Module              Terms
=================== ============================================================================
``alr_cd_load``     A row token taken, the first cycle of a load, a row buffer or top-line
                    request accepted, read data taken, the block-sum stage, the end of a load
``alr_cd_mbprep``   A start, or a valid in any of the seven stages
``alr_cd_blkprep``  A start, or a valid in either stage
``alr_cd_engine``   A row issued, a valid in stages P to C, the block, macroblock and start
                    pulses
``alr_cd_rank``     A valid in either stage
``alr_cd_decide``   The assembly register moving to the hold register, the hold register moving
                    to the output register, or the output taken (``o_mb_valid`` and
                    ``i_mb_ready``)
=================== ============================================================================

While the clock is stopped every register keeps its value, so the loaded halves, the reference
sets and the assembly, hold and output registers need no clock to hold a macroblock. A waiting
transfer completes as follows. The ready or valid that completes it (``i_mb_ready``,
``i_rb_ready``, ``i_nbr_ready``, ``i_row_valid``, ``i_rb_data_valid`` or ``i_nbr_data_valid``)
enters ``o_busy`` through combinational logic in the same cycle. The gate latches its enable
while the clock is low, so the edge that ends the transfer cycle reaches the unit and the output
register is cleared or reloaded there. These inputs are therefore timed into the gate enable
within one cycle, like any other path to it. Every internal start and result pulse is itself a
term of ``o_busy``, so a pulse never outlasts one cycle when the clock stops behind it.
``o_row_release`` is the exception. It is high in the cycle after the end of a load, and that
cycle is always the start of ``alr_cd_mbprep`` on the half just loaded, because the 16x16
reference step takes the halves in the order in which they are loaded and a half is loaded
again only after its release has cleared its ready flag. The assertion
``a_release_clocked`` checks that the release cycle is clocked.

Every datapath register loads only in a cycle in which its stage valid or the handshake that
delivers its operand is high. The registers below load in every clocked cycle. They are all
control bits, and none of them is a datapath register.

============================================ ================== ===============================
Register                                     Module             Reason
============================================ ================== ===============================
``sum_valid_r``, ``release_r``, ``loaded_r`` ``alr_cd_load``    Valid of the block-sum stage,
                                                                the release pulse, half flags
                                                                cleared by a release
``valid_r``, ``ready_r``                     ``alr_cd_mbprep``  Stage valids, half flags
``valid1_r``, ``valid2_r``, ``busy_r``,      ``alr_cd_blkprep`` Stage valids, set flags
``full_r``                                                      cleared by a release
``p_valid_r``, ``a_valid_r``, ``t_valid_r``, ``alr_cd_engine``  Stage valids and result pulses
``c_valid_r``, ``mb_start_r``,
``blk_valid_r``, ``mb_valid_r``
``compare_valid_r``, ``out_valid_r``         ``alr_cd_rank``    Valid bits of both stages
============================================ ================== ===============================

Because the clock stops while a macroblock waits for ``alr_rc``, the enable duty of ``alr_cd``
over the ``top.perf`` frames at QP 37 is 18.2% (``make test``, ``top.perf``), against at most
70% required.

Abort and reset
---------------

On ``i_flush`` the control registers return to their reset values in the next cycle, requests
are dropped and read data that arrives later is ignored, because no load is active.
``o_idle`` is high when no token, load, half, reference set, engine row, rank or macroblock is
held. All ready outputs are low while ``i_rst_n`` is low or ``i_flush`` is high.

Assertions
----------

=========================== ========================================================================
Assertion                   Checks
=========================== ========================================================================
``a_rb_stable``,            A waiting row buffer or top-line request, and a waiting output, stay
``a_nbr_stable``,           unchanged
``a_mb_stable``
``a_row_token_stable``      The row token stays unchanged while it waits
``a_read_held_slot``        A row buffer read is to a slot taken and not yet released
``a_release_held_slot``,    A release is for a row that is held, once per row, and lasts one cycle
``a_release_per_row``,
``a_release_pulse``
``a_release_clocked``       A row release falls in a cycle in which ``alr_cd_mbprep`` is busy
``a_accept_free_slot``      A token does not name a slot still held
``a_rb_data_expected``,     Read data only for requests made, at most two top-line reads
``a_nbr_outstanding``       outstanding
``a_load_into_free_half``,  A load goes to a free half, the engine reads only loaded and prepared
``a_half_ready_at_start``,  halves and full reference sets, and a set is released only when full
``a_half_held``,
``a_set_ready_at_block``,
``a_release_full``
``a_assembly_free``         A ranked block does not overwrite a complete macroblock
``a_flight_limit``          At most two macroblocks between the engine and the output register
``a_pos_range``             Position fields are inside the frame and availability is consistent
``a_i16_mode_available``,   The Intra 16x16 mode is available, counts are 1 to 4, candidates
``a_count_range``,          below the count are 8x8 modes and the others are 15
``a_cand_range``
``a_dc_always``             8x8 DC is available in each block
``a_idle_quiet``            No request or output while idle
=========================== ========================================================================

Verification
------------

``dv/unit/cd`` serves the row buffer and the top line from each frame and compares all fields
of each ``cd_mb_t`` with the reference model's macroblock trace. The ``prepare`` script
generates the content, runs the model and writes the padded source, the bottom line of each
macroblock of the model's padded reconstruction and the expected fields into one vector file.
The testbench runs the unit behind a clock gate enabled by its ``o_busy``, from random register
contents. A second instance runs on the free clock with the same inputs, and in every cycle
outside reset and flush the testbench checks that both give the same valids, readies,
``o_idle``, ``o_busy`` and release pulse, and the same request or macroblock while its valid is
high. A gating term that is missing shows up there as a divergence.

The top-line port holds each read until the testbench has committed the macroblock it needs.
Commits follow the unit's output in address order, each after a random lag. The testbench checks
that each top-line read is for the column of ``need_addr`` and is served before the macroblock
below commits, that rows are released in order after all 16 words per column were
read, and that the unit is idle after each pass.

The 22 frames include horizontal and vertical ramps, diagonal gradients, a smooth plane and a
plane alternating with noise by macroblock (Intra 16x16 plane next to Intra 8x8), uniform and
Gaussian noise, edges, checkerboards, flat fields, three ffmpeg test sources, widths of 16 and 32
pixels with slices of several macroblocks, a frame of 50x38 pixels with bottom and right
padding, a single-macroblock frame, slices that start in the middle of a row, and QP 12, 22,
37 and 51.

==== ===== ====== ============ ===== ============ =============================================
Pass Stall Commit Latencies    Row   Reads that   Result
           lag    (rb, top)    slots waited for a
                                     commit
==== ===== ====== ============ ===== ============ =============================================
0    25%   0..40  2, 1         3     36           315 macroblocks match
1    0%    0..4   4, 2         4     26           315 match, 32 cycles per macroblock (average
                                                  and maximum over 247 intervals), checked
                                                  against 40
2    60%   0..150 1, 4         2     56           315 match
3    15%   0..20  3, 3         3     27           337 match, with flushes and resets in the
                                                  middle of five frames, each frame restarted
                                                  from row 0
==== ===== ====== ============ ===== ============ =============================================

The stall percentage applies to each ready and to the offer of row tokens. The throughput of
pass 1 is measured between consecutive outputs in frames at least four macroblocks wide,
excluding the first macroblock of each frame. Reset is released in a cycle in which a row token
is already offered, and the testbench checks that this first access is taken.
