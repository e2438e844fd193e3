Rate control
============

``alr_rc`` gives each macroblock its QP and passes it on to the two reconstruction loops. A job
with RC_ENABLE 0 codes every macroblock at the job's ``qp``. A job with RC_ENABLE 1 codes row
``r`` at a row QP from a buffer model on the exact bit counts of rows 0 to ``r - 2``, and adds an
activity offset per macroblock, as the encoding rules specify under Rate control. The unit turns
each ``cd_mb_t`` from ``alr_cd`` into a ``loop_mb_t`` with ``reduced`` at 0, and offers it to
``alr_fd`` and ``alr_chroma`` on one data bus with two valid/ready pairs. It runs on its own gated
clock, enabled by ``o_busy``, and holds no state from one frame to the next.

Ports
-----

======================= ==== ===============================================================
Port                    Dir  Description
======================= ==== ===============================================================
``i_jobs``              in   Job parameters, read by the job slot of each macroblock and
                             of each bit count
``i_mb_valid``,         in   Coarse decision of one macroblock, including ``activity``
``i_mb``
``o_mb_ready``          out  The macroblock is taken in this cycle
``o_mb``                out  ``loop_mb_t`` at the head of the queue, shared by both loops
``o_fd_valid``          out  The head is offered to ``alr_fd``
``i_fd_ready``          in   ``alr_fd`` takes the head in this cycle
``o_chroma_valid``      out  The head is offered to ``alr_chroma``
``i_chroma_ready``      in   ``alr_chroma`` takes the head in this cycle
``i_bits_valid``,       in   Bits of one macroblock (``mb_bits_t``) from ``alr_cabac``, one per
``i_bits``                   macroblock in coding order. There is no ready, and every count is
                             taken in the cycle it is offered.
``i_flush``             in   Drop all macroblocks and counts and return to idle
``o_idle``              out  No macroblock, row count or row QP computation is held
``o_busy``              out  Clock enable, see Clock enable
======================= ==== ===============================================================

Macroblock path
---------------

A macroblock passes two registered stages and then the fork queue. The path takes one
macroblock per cycle while nothing waits.

============ ==================================================================================
Stage        Work
============ ==================================================================================
Input        ``la = L(activity)`` and ``la - (avg >> 3)`` into ``one_diff_r``. The running
             average ``avg_r`` is updated for jobs with RC_ENABLE 1, and it restarts at
             ``la << 3`` on macroblock address 0.
One          Offset ``Clip3(-6, 6, (s * one_diff_r + 8) >> 4)`` into ``two_offset_r``
Two          QP, then a push into the fork queue
============ ==================================================================================

In stage two the QP is the job's ``qp`` for RC_ENABLE 0. For RC_ENABLE 1 it is
``Clip3(QPMIN, QPMAX, QPR(r) + offset)``, where ``QPR(r)`` is the job's ``qp`` on rows 0 and 1
and otherwise the row QP register of the row's parity. A macroblock of row 2 or later waits in
stage two until its row QP has been computed, that is until ``mb_y < next_row_r``.

Row QP
------

The bit counts arrive in coding order. For a job with RC_ENABLE 1, ``alr_rc`` counts the column
and row of each count itself (address 0 restarts both) and keeps the sum of the current row and
of the frame. At the end of row ``y`` with ``y + 2 < height_mbs`` the two sums are pushed into a
two-entry queue. Later rows are never needed.

The row QP engine works on the frame of the last macroblock that left stage two. The first
macroblock of each frame restarts it, with ``next_row_r`` at 2 and both row QP registers at the
job's ``qp``. Whenever the sums queue holds an entry and ``next_row_r`` is below ``height_mbs``,
the engine takes the entry and computes ``QPR(next_row_r)`` through four register stages, one
row at a time:

===== =======================================================================================
Cycle Registers
===== =======================================================================================
s1    ``b`` (row ``r - 2``), ``T - U``, ``N = height_mbs - r + 1``, ``U >= T``, ``b == 0``
s2    ``b * N`` (41 bits, a 32 x 9 multiply with the cycle to itself) and ``L(T - U)``
s3    ``L(b * N)``
s4    ``dq``
===== =======================================================================================

In the cycle in which s4 holds ``dq``, ``Clip3(QPMIN, QPMAX, QPR(r - 2) + dq)`` replaces
``QPR(r - 2)`` in the register of the row's parity, and ``next_row_r`` advances. ``L`` normalizes its operand in six
shift steps of 32, 16, 8, 4, 2 and 1 bits, so the leading one and the three bits below it come
from a fixed position. No step divides.

The engine computes row ``r`` only after the counts of row ``r - 2`` are complete, and those
arrive only after every macroblock of row ``r - 2`` has left ``alr_rc``. The register that row
``r`` overwrites is therefore no longer read, and at most two row entries wait in the sums
queue. Because each row QP depends only on bit counts and on the job, the QP of a macroblock
does not depend on when its counts arrive. In frames one or a few macroblocks wide, stage two
waits for the counts of the row two above, which then bounds the macroblock rate.

======================= =======================================================================
Register                Meaning
======================= =======================================================================
``avg_r``               Running activity average, 11 bits, in 64ths of a power of two
``col_r``, ``row_r``    Position of the next bit count in its frame
``row_sum_r``           Bits of the current row, 32 bits
``total_r``             Bits of the frame so far, 32 bits
``active_r``            The engine's frame has RC_ENABLE 1
``frame_job_r``         Job slot of the engine's frame
``next_row_r``          Row whose QP is computed next
``row_qp_r``            Row QP of the last even and the last odd row computed
``fd_taken_r``          ``alr_fd`` has taken the head of the fork queue
``chroma_taken_r``      ``alr_chroma`` has taken the head of the fork queue
======================= =======================================================================

Fork
----

The head of the two-entry fork queue drives ``o_mb`` and is offered to both loops. Each loop
takes it once. A taken flag per loop, set by its handshake, withdraws that loop's valid, and the
head leaves the queue in the cycle in which the second loop takes it. The flags then clear for
the next head. Because the data bus is shared, a loop can be at most one macroblock ahead of the
other. With both loops ready the unit passes one macroblock per cycle.

Clock enable
------------

``o_busy`` is high in a cycle in which the unit has work: a macroblock is taken, moves from
stage one to two or into the fork queue, a loop takes the head, a bit count arrives, a row sum
is pushed, or the row QP engine starts or runs. A bit count of a job with RC_ENABLE 0 opens the
clock for its cycle and changes no register. A macroblock that waits for its row QP, and a head
that waits for the loops, keep the clock off. Datapath registers load only with the handshake or
stage valid that brings their operands.

Abort and reset
---------------

``i_flush`` and reset empty both stages and both queues, stop the row QP engine and clear the
taken flags and the count position. A macroblock that only one loop has taken is dropped with
the rest. ``o_mb_ready``, ``o_fd_valid`` and ``o_chroma_valid`` are low while ``i_rst_n`` is low,
and ``o_mb_ready`` is also low during a flush.

Assertions
----------

========================== ===================================================================
Assertion                  Checks
========================== ===================================================================
``a_in_stable``            A waiting ``cd_mb_t`` stays unchanged
``a_fd_stable``,           A head offered and not taken stays unchanged
``a_chroma_stable``
``a_held_until_both``      After one loop has taken the head, it stays until the other takes it
``a_taken_not_both``       The head does not stay after both loops have taken it
``a_qp_range``             The QP is at most 51 and ``reduced`` is 0
``a_fixed_qp``             With RC_ENABLE 0 the QP is the job's ``qp``
``a_target_qp``            With RC_ENABLE 1 the QP lies within QPMIN and QPMAX
``a_sums_room``            A row sum never meets a full sums queue
``a_row_slot_live``        The engine never overwrites the row QP of a row still in stage two
``a_frame_start_idle``     A frame starts with no computation and no row sum pending
========================== ===================================================================

The FIFO wrapper adds its own checks on its count and its output.

Verification
------------

``dv/unit/rc`` sends whole frames of ``cd_mb_t`` through the unit, each on the next job slot
with its own random job: fixed QP or rate control, random QPJ, QPMIN and QPMAX (including
QPMIN equal to QPMAX and QPJ outside the bounds), a random target (including 0 and 2^32 - 1)
and AQ strength 0 to 7. Frames are 1 to 8 macroblocks wide and 1 to 8 rows high, or 1 to 2 wide
and 8 to 24 high. Positions, flags and slices are consistent within a frame, the activity is
random over its whole range, and the other fields are random. Every macroblock gets a random bit
count of 0 to 65,535. A slot takes a new frame only once every bit count of its previous frame
has been delivered.

The expected QP of every macroblock comes from the reference model's rate-control functions
(``dv/model/rc.c``, compiled into the test through DPI-C), which see each frame's bits in order
and without any timing. The bit count of a macroblock is delivered on ``i_bits`` only after both
loops have taken it, in coding order, with random gaps and with pauses of 20 to 300 cycles. The
clock is gated by ``o_busy`` and starts from random register contents. Each loop checks each
descriptor it takes against the expected ``loop_mb_t`` in order, and the testbench checks that
the two loops do not drift more than one descriptor apart and that both see the same head.

=================================== ============================================================
Phase                               Setting
=================================== ============================================================
Random                              30% stalls at the input, on both loops and on the bits
``alr_fd`` slow                     90% stalls on ``alr_fd``, 5% on ``alr_chroma``
``alr_chroma`` slow                 5% on ``alr_fd``, 90% on ``alr_chroma``
Flush, then random                  50%, 20% and 60% stalls, 70% on the bits
Reset, then random                  no input stalls, 50% on both loops, 90% on the bits
Stream                              no stalls, 200 descriptors of fixed-QP frames in at most
                                    205 cycles
Timing                              8 frames with bits on time and no stalls, then the same
                                    frames, jobs and bits with heavy stalls and late bits
Random                              40% stalls to the end of 6,000 descriptors
=================================== ============================================================

The timing phase compares the QPs of the two runs with each other, macroblock by macroblock, so
a row QP that depends on when the bits arrive fails even where it matches the model. A flush or
reset drops the frame being sent and the bits still to come. Reset is released in a cycle in
which the first macroblock of a frame is offered, and the testbench checks that it is taken.

============= ================================ =================================================
Variant       Frames                           Extra checks
============= ================================ =================================================
``default``   RC_ENABLE 0 only                 none
``target``    75% with RC_ENABLE 1             ``o_busy`` is high whenever ``i_bits_valid`` is
                                               high, and the cycles for 200 descriptors of
                                               rate-controlled frames without stalls are printed
============= ================================ =================================================

Timing
------

``make synth SYN_UNIT=rc`` maps the unit onto ASAP7 and times it at the slow corner before
placement. The worst setup slack is +67.0 ps, on the path from ``i_jobs`` (the frame height)
through the row QP engine's start condition to ``o_busy``, which carries the SDC's input and
output delays at both ends. The worst path that ends in a register starts at ``i_bits`` and
ends in ``total_r`` (+98.8 ps). The multiply and the two leading-one steps are not among the
five worst paths. The run printed these figures and then stopped with an error at its last
step, because the area line of the synthesis report is named differently for this unit than
the target expects.

Later work
----------

The hard byte cap is not built. It will code the rest of a frame at QP 51 as Intra 16x16 DC with
zero residual (``reduced`` set) once the bytes written plus a reserve would exceed the cap,
using the bit count of macroblock ``n - D`` for macroblock ``n``, together with an assertion that
the unit never waits for a count in steady state. Until then a nonzero BYTE_CAP is refused at
push.
