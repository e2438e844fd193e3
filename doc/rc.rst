Rate control
============

``alr_rc`` gives each macroblock its QP and passes it on to the two reconstruction loops. In
this build the QP is fixed: every macroblock gets the ``qp`` of its job, and ``reduced`` is 0.
The unit turns each ``cd_mb_t`` from ``alr_cd`` into a ``loop_mb_t`` and offers it to
``alr_fd`` and ``alr_chroma`` on one data bus with two valid/ready pairs. It runs on its own
gated clock, enabled by ``o_busy``.

Ports
-----

======================= ==== ===============================================================
Port                    Dir  Description
======================= ==== ===============================================================
``i_jobs``              in   Job parameters, ``qp`` of the job named by the macroblock
``i_mb_valid``,         in   Coarse decision of one macroblock
``i_mb``
``o_mb_ready``          out  The macroblock is taken in this cycle
``o_mb``                out  ``loop_mb_t`` at the head of the queue, shared by both loops
``o_fd_valid``          out  The head is offered to ``alr_fd``
``i_fd_ready``          in   ``alr_fd`` takes the head in this cycle
``o_chroma_valid``      out  The head is offered to ``alr_chroma``
``i_chroma_ready``      in   ``alr_chroma`` takes the head in this cycle
``i_bits_valid``,       in   Bits of one macroblock from ``alr_cabac``, not used in this build
``i_bits``
``i_flush``             in   Drop all macroblocks and return to idle
``o_idle``              out  The queue is empty
``o_busy``              out  Clock enable, high when the queue holds a macroblock or
                             ``i_mb_valid`` is high
======================= ==== ===============================================================

Fork
----

The QP is looked up from the job when a macroblock enters a two-entry ``alr_fifo``. The head of
the queue drives ``o_mb`` and is offered to both loops. Each loop takes it once. A taken flag
per loop, set by its handshake, withdraws that loop's valid, and the head leaves the queue in
the cycle in which the second loop takes it. The flags then clear for the next head.

========================== ===================================================================
Register                   Meaning
========================== ===================================================================
``fd_taken_r``             ``alr_fd`` has taken the head
``chroma_taken_r``         ``alr_chroma`` has taken the head
========================== ===================================================================

Because the data bus is shared, a loop can be at most one macroblock ahead of the other. The
second entry of the queue takes the next macroblock from ``alr_cd`` while the head waits for
the slower loop, and ``alr_cd`` is stalled only when both entries are full. With both loops
ready the unit passes one macroblock per cycle.

The bit counts from ``alr_cabac`` are not used until rate control is built. The lint waiver
for ``i_bits_valid`` and ``i_bits`` carries that reason.

Abort and reset
---------------

``i_flush`` and reset empty the queue and clear both taken flags. A macroblock that only one
loop has taken is dropped with the rest. ``o_mb_ready``, ``o_fd_valid`` and ``o_chroma_valid``
are low while ``i_rst_n`` is low, and ``o_mb_ready`` is also low during a flush.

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
``a_fixed_qp``             The QP is at most 51 and ``reduced`` is 0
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

The ``target`` variant is listed in ``dv/known_failures.txt`` until rate control is built.

Later work
----------

Rate control itself comes later, specified in the encoding rules when it is built:

- the frame target in bits and a per-row QP from a buffer model on that target, using the exact
  bit count through the end of row ``r - 2`` for row ``r``;
- an activity-adaptive offset per macroblock from the ``activity`` of ``alr_cd``, without a
  divider, bounded by the job's minimum and maximum QP;
- the hard byte cap, which codes the rest of a frame at QP 51 as Intra 16x16 DC with zero
  residual (``reduced`` set) once the bytes written plus the reserve would exceed it, with the
  bit count of macroblock ``n - D`` used for macroblock ``n``;
- an assertion that the unit never waits for a bit count in steady state.

Only the QP source changes. The fork and its ports stay as they are.
