Encoding rules
==============

This document fixes every choice that the H.264 standard leaves to the encoder, so that the
reference model and the RTL produce the same stream bit for bit. Where a rule says "as the
standard", it refers to ITU-T Recommendation H.264 (Advanced video coding for generic audiovisual
services) and the clause named, and the encoder does exactly what a conforming decoder does.

Every frame is coded as one IDR picture of High profile, 4:2:0, 8 bits, frame coded, with
CABAC. Every macroblock is decided as either I_NxN with ``transform_size_8x8_flag`` equal to 1
(called Intra 8x8 below) or one of the Intra 16x16 types, and a macroblock whose coding is too
large is sent as I_PCM instead (see Macroblock size). There is no Intra 4x4. Scaling lists are
flat. Arithmetic shifts of negative values round towards minus infinity, and
``Clip3``, ``Abs`` and ``Sign`` are as defined in the standard.

Frames and slices
-----------------

A job gives the width ``W`` and height ``H`` (both even) and the planes in memory. The coded
size is ``16 * WM`` by ``16 * HM`` with ``WM = ceil(W / 16)`` and ``HM = ceil(H / 16)``. Pixels
right of column ``W - 1`` repeat column ``W - 1``, and lines below line ``H - 1`` repeat line
``H - 1``. Chroma is padded the same way on its own grid (the last Cb,Cr pair and the last
chroma line are repeated). The padded frame is what the encoder codes, and the SPS crops it back
to ``W`` by ``H``.

Macroblock addresses run in raster order from 0 to ``WM * HM - 1``. Slice ``k`` contains the
addresses from ``k * S`` up to and including ``min((k + 1) * S, WM * HM) - 1``, where ``S`` is the
job's slice size in macroblocks.

Neighbour availability
~~~~~~~~~~~~~~~~~~~~~~

A neighbouring macroblock (A left, B above, C above right, D above left) is available when it
lies inside the frame and its address is at or above the first address of the current slice.
Availability of neighbouring 8x8 blocks and of individual reference samples follows the
standard (clauses 6.4.11 and 8.3.2.2). Within a macroblock this gives, for the samples above and
to the right of each 8x8 block:

=========== =========================== ===================================
8x8 block   samples p[8..15, -1]        sample p[-1, -1]
=========== =========================== ===================================
0           macroblock B                macroblock D
1           macroblock C                macroblock B
2           block 1 of this macroblock  macroblock A
3           never available             block 0 of this macroblock
=========== =========================== ===================================

When p[8..15, -1] is not available but p[0..7, -1] is, it is substituted by p[7, -1] as the
standard prescribes.

Prediction
----------

Intra 8x8 prediction (nine modes, with the reference sample filtering of clause 8.3.2.2.1),
Intra 16x16 prediction (four modes, clause 8.3.3) and chroma prediction (four modes, clause
8.3.4) are computed exactly as the standard computes them. A mode may be used only when every
reference sample it needs is available:

=================================== ======================================================
Mode                                Needs
=================================== ======================================================
8x8 vertical (0), diagonal down     the samples above (p[0..7, -1])
left (3), vertical left (7)
8x8 horizontal (1), horizontal up   the samples to the left (p[-1, 0..7])
(8)
8x8 DC (2)                          nothing
8x8 diagonal down right (4),        above, left and p[-1, -1]
vertical right (5), horizontal
down (6)
16x16 vertical (0)                  macroblock B
16x16 horizontal (1)                macroblock A
16x16 DC (2)                        nothing
16x16 plane (3)                     macroblocks A, B and D
chroma DC (0)                       nothing
chroma horizontal (1)               macroblock A
chroma vertical (2)                 macroblock B
chroma plane (3)                    macroblocks A, B and D
=================================== ======================================================

Coarse decision
---------------

The coarse decision ranks luma modes on the source frame. Its reference samples are taken as
follows: a sample on the line directly above the macroblock (y = -1 in macroblock coordinates)
is the reconstructed sample of the macroblock above, as committed to the top line. Every other
reference sample, inside the current macroblock or in the macroblock to its left, is the padded
source sample. The 8x8 reference filtering is applied to these samples as it would be to
reconstructed ones. Availability is that of the previous section.

For every available Intra 16x16 mode ``m``, ``SAD16[m]`` is the sum over the 256 luma samples of
``Abs(source - prediction)``. For every 8x8 block ``b`` and every available Intra 8x8 mode ``m``,
``SAD8[b][m]`` is the same sum over the block's 64 samples.

The block size is chosen with the lambda of the job's QP field (``QPJ``, the fixed QP or the
initial QP of rate control) from the table under Fine decision::

    best16 = min over available m of SAD16[m]
    sum8   = sum over b of (min over available m of SAD8[b][m])
    Intra 16x16 is chosen when 2 * best16 <= 3 * sum8 + 96 * lambda(QPJ)

The factor 3/2 on ``sum8`` allows for the source references of the 8x8 blocks, which make their
SAD lower than it is on the reconstructed references of the fine decision, and for the weak
match between SAD and SATD on periodic texture. The ``96 * lambda`` term is a bias towards
Intra 16x16 that covers the mode bits of the four 8x8 blocks and grows with QP. Both constants
were chosen from a grid evaluated on the fit set of the model's efficiency cases (see the
reference model's Coding efficiency section).

For Intra 16x16 the chosen mode is the available mode with the lowest ``SAD16``. A tie is won
by the first mode in the order DC (2), vertical (0), horizontal (1), plane (3), because the DC
prediction averages 32 references and is the least affected when the fine decision replaces the
source references by reconstructed ones. Each block gets up to four candidates, used when
Intra 8x8 is chosen: its available modes sorted by ascending ``SAD8``, a tie ordered by
ascending mode number, truncated to four. A block with fewer than four available modes has that
many candidates.

The activity of a macroblock, used by adaptive quantization, is::

    activity = sum over b of (sum over the block's samples of Abs(source - mean_b))
    mean_b   = (sum of the block's 64 source samples + 32) >> 6

Fine decision
-------------

The fine decision evaluates the candidates of each 8x8 block of an Intra 8x8 macroblock, in
their rank order, on reconstructed reference samples (the committed reconstruction of earlier
blocks and macroblocks, filtered as the standard prescribes). For candidate mode ``m``::

    D[y][x] = source - prediction              (8x8, x and y from 0 to 7)
    T       = Hd * D * Hd                      (Hd is the 8x8 Hadamard matrix of +1 and -1)
    SATD    = (sum of Abs(T[y][x]) + 2) >> 2
    bits    = 1 if m equals predIntra8x8PredMode, otherwise 4
    cost    = SATD + lambda(QP) * bits

``predIntra8x8PredMode`` is derived as the standard derives it (clause 8.3.2.1) from the final
modes of the neighbouring blocks: DC (2) when the left or the upper 8x8 block is not available,
DC for a neighbour in an Intra 16x16 macroblock, otherwise the smaller of the two neighbouring
modes. ``QP`` is the macroblock's QP. The candidate with the lowest cost wins, and a tie keeps
the earlier candidate. The sum of absolute values does not depend on the row order of ``Hd``.

An Intra 16x16 macroblock is predicted with the single mode chosen by the coarse decision.

=== ===== === ===== === ===== === ===== === ===== === ===== === ===== === ===== === =====
QP  λ     QP  λ     QP  λ     QP  λ     QP  λ     QP  λ     QP  λ     QP  λ     QP  λ
=== ===== === ===== === ===== === ===== === ===== === ===== === ===== === ===== === =====
0   1     6   1     12  1     18  2     24  4     30  7     36  15    42  30    48  59
1   1     7   1     13  1     19  2     25  4     31  8     37  17    43  33    49  66
2   1     8   1     14  1     20  2     26  5     32  9     38  19    44  37    50  74
3   1     9   1     15  1     21  3     27  5     33  10    39  21    45  42    51  83
4   1     10  1     16  1     22  3     28  6     34  12    40  23    46  47
5   1     11  1     17  2     23  3     29  7     35  13    41  26    47  53
=== ===== === ===== === ===== === ===== === ===== === ===== === ===== === ===== === =====

The table is ``max(1, floor(0.5 + sqrt(0.85 * 2^((QP - 12) / 3))))``, given here as integers
because the integers are normative.

Chroma mode
-----------

The chroma mode is chosen per macroblock by SAD on reconstructed reference samples:
``SADC[m]`` is the sum over the 64 Cb and the 64 Cr samples of ``Abs(source - prediction)`` for
every available mode ``m``, and the lowest wins. Modes are compared in the order DC (0),
horizontal (1), vertical (2), plane (3), and a tie keeps the earlier mode.

Quantization parameters
-----------------------

With a fixed QP (RC_ENABLE 0) every macroblock uses the job's QP. With rate control on, the QP
of each macroblock is set as the section Rate control below describes. The chroma QP is
``QPc = table[Clip3(0, 51, QP + chroma_qp_offset)]`` with the standard's table (clause 8.5.8):
values below 30 map to themselves, and 30 to 51 map to 29, 30, 31, 32, 32, 33, 34, 34, 35, 35,
36, 36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39.

In the tables below ``m = QP % 6`` and ``e = QP / 6`` (for chroma, of ``QPc``). These are
constants of the QP, so neither needs a divider.

Forward transforms
------------------

The residual ``d = source - prediction`` is transformed with integer butterflies, first along
every row and then along every column.

The 4x4 forward transform of a row or column ``d0..d3``::

    s03 = d0 + d3    s12 = d1 + d2    t03 = d0 - d3    t12 = d1 - d2
    o0 = s03 + s12   o2 = s03 - s12   o1 = 2 * t03 + t12   o3 = t03 - 2 * t12

The 8x8 forward transform of a row or column ``d0..d7``::

    s07 = d0 + d7    s16 = d1 + d6    s25 = d2 + d5    s34 = d3 + d4
    t07 = d0 - d7    t16 = d1 - d6    t25 = d2 - d5    t34 = d3 - d4
    a0 = s07 + s34   a1 = s16 + s25   a2 = s07 - s34   a3 = s16 - s25
    a4 = t16 + t25 + (t07 + (t07 >> 1))
    a5 = t07 - t34 - (t25 + (t25 >> 1))
    a6 = t07 + t34 - (t16 + (t16 >> 1))
    a7 = t16 - t25 + (t34 + (t34 >> 1))
    o0 = a0 + a1           o4 = a0 - a1
    o2 = a2 + (a3 >> 1)    o6 = (a2 >> 1) - a3
    o1 = a4 + (a7 >> 2)    o7 = (a4 >> 2) - a7
    o3 = a5 + (a6 >> 2)    o5 = a6 - (a5 >> 2)

For an Intra 16x16 macroblock, each 4x4 block is transformed, and the 16 DC coefficients, placed
in a 4x4 matrix ``C`` by block position (column index = x / 4, row index = y / 4), are
transformed again::

    F = (H4 * C * H4) >> 1      H4 = [[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]]

For chroma, each 4x4 block of Cb and of Cr is transformed, and the four DC coefficients of a
plane, in a 2x2 matrix by block position, are transformed with ``F = H2 * C * H2``,
``H2 = [[1, 1], [1, -1]]``, without a shift.

Quantization
------------

Quantization is a dead-zone quantizer with a rounding offset of one third::

    level = Sign(c) * ((Abs(c) * MF + f) >> q)

=============================== ================= =========================================
Coefficients                    q                 f
=============================== ================= =========================================
8x8 luma                        16 + e            floor(2^q / 3)
4x4 AC (16x16 AC, chroma AC)    15 + e            floor(2^q / 3)
16x16 DC, chroma DC             16 + e            2 * floor(2^(15 + e) / 3)
=============================== ================= =========================================

``MF`` depends on ``m`` and on the coefficient's position class. For 4x4 blocks (row ``i``,
column ``j``) class 0 has ``i`` and ``j`` both even, class 1 has both odd, and class 2 is the
rest. For 8x8 blocks class 0 has ``i % 4 == 0`` and ``j % 4 == 0``, class 1 has ``i`` and ``j``
both odd, class 2 has ``i % 4 == 2`` and ``j % 4 == 2``, class 3 has one index a multiple of 4
and the other odd, class 4 has one index a multiple of 4 and the other equal to 2 modulo 4, and
class 5 has one index odd and the other equal to 2 modulo 4. The DC paths use class 0 of the
4x4 table.

=== ====== ===== ===== ====== ===== ====== ===== ===== ======
m   4x4 MF              8x8 MF
--- ------------------- ------------------------------------------
.   c0     c1    c2    c0     c1    c2     c3    c4    c5
=== ====== ===== ===== ====== ===== ====== ===== ===== ======
0   13107  5243  8066  13107  11428 20972  12222 16777 15481
1   11916  4660  7490  11916  10826 19174  11058 14980 14290
2   10082  4194  6554  10082  8943  15978  9675  12710 11985
3   9362   3647  5825  9362   8228  14913  8931  11984 11259
4   8192   3355  5243  8192   7346  13159  7740  10486 9777
5   7282   2893  4559  7282   6428  11570  6830  9118  8640
=== ====== ===== ===== ====== ===== ====== ===== ===== ======

Levels are held in 16 bits. At QP 0 the largest possible magnitude is below 2^14, so no level
is clipped.

Reconstruction
--------------

Levels are scaled, inverse transformed and added to the prediction exactly as a decoder does
(clauses 8.5.10 to 8.5.15, with flat weights of 16), and the result is clipped to 0..255. The
reconstruction is therefore the picture a decoder produces before the deblocking filter. The
encoder itself never deblocks, because nothing it codes is predicted from a deblocked picture.

Syntax
------

Coefficient order
~~~~~~~~~~~~~~~~~

Levels are listed in the frame zig-zag scan of the standard (4x4 and 8x8, frame macroblocks).
For an Intra 16x16 macroblock the DC levels ``F`` are scanned with the 4x4 zig-zag scan, and each
4x4 block's 15 AC levels with the 4x4 zig-zag scan from position 1. Blocks are in the standard's
order (``luma4x4BlkIdx``, ``luma8x8BlkIdx``, Cb before Cr).

Coded block pattern
~~~~~~~~~~~~~~~~~~~

For Intra 8x8, bit ``b`` of ``CodedBlockPatternLuma`` is 1 when block ``b`` has a nonzero level.
For Intra 16x16 it is 15 when any AC level of the macroblock is nonzero and 0 otherwise.
``CodedBlockPatternChroma`` is 2 when any chroma AC level is nonzero, otherwise 1 when any
chroma DC level is nonzero, otherwise 0.

Macroblock layer
~~~~~~~~~~~~~~~~

An Intra 8x8 macroblock sends ``mb_type`` I_NxN (0), ``transform_size_8x8_flag`` 1, for each
block ``prev_intra8x8_pred_mode_flag`` (1 when the mode equals ``predIntra8x8PredMode``) or
``rem_intra8x8_pred_mode`` (the mode, less one when it is above the predicted mode),
``intra_chroma_pred_mode``, ``coded_block_pattern``, then ``mb_qp_delta`` and the residual only
when the pattern is nonzero.

An Intra 16x16 macroblock sends ``mb_type`` ``1 + mode + 4 * CodedBlockPatternChroma + 12 *
(CodedBlockPatternLuma == 15)``, ``intra_chroma_pred_mode``, ``mb_qp_delta`` and its residual:
the DC block always, the AC blocks when ``CodedBlockPatternLuma`` is 15.

``mb_qp_delta`` is the macroblock's QP minus ``QP_pred``, brought into -26 to 25 by adding or
subtracting 52, as the decoding rules of the standard require. ``QP_pred`` is the slice QP for the
first macroblock of a slice and otherwise the QP of the previous macroblock in the slice. A
macroblock that sends no ``mb_qp_delta`` keeps ``QP_pred`` as its QP for this purpose, whatever
QP its (all-zero) levels were quantized with. The slice QP is the QP of the slice's first
macroblock.

Every macroblock is followed by ``end_of_slice_flag``, 1 after the last macroblock of the slice.
Binarization, context index selection (including ``coded_block_flag`` with neighbours coded
with the 8x8 transform, whose flag counts as 1 when their coded block pattern bit is set) and
arithmetic coding are those of the standard (clause 9.3). ``coded_block_flag`` is not sent for
8x8 luma blocks, as the standard prescribes for 4:2:0.

Bits per macroblock
~~~~~~~~~~~~~~~~~~~

``B`` is the number of bits of the slice data written since the start of the slice, plus
``bitsOutstanding``, less 1 while ``firstBitFlag`` is 1 and ``bitsOutstanding`` is above 0. The
written bits are those the arithmetic coder has put, without the bits dropped by
``firstBitFlag``, and the alignment zeros and samples of I_PCM macroblocks. The bits of a
macroblock are ``B`` after its ``end_of_slice_flag`` minus ``B`` after the previous
macroblock's (0 for the first macroblock of a slice). For the last macroblock of a slice ``B``
is taken after the flush, so it includes the stop bit but not the alignment zeros.

The dropped first bit thus leaves ``B`` at the coder's first renormalization, and every later
renormalization adds one bit. It is not kept in ``B`` until PutBit resolves it, because PutBit
can resolve it between two bins that ``alr_cabac`` updates in one step, where no per-bin state
is formed. A count that kept it until then would agree with ``B`` after the flush, and would
move at most one bit between two macroblocks of the slice.

Parameter sets and headers
--------------------------

Every frame starts with an SPS and a PPS. Every NAL unit starts with the four-byte start code
``00 00 00 01`` and has ``nal_ref_idc`` 3. Emulation prevention is applied to each NAL unit's
payload, across the boundary between the slice header and the slice data.

SPS (``nal_unit_type`` 7):

=============================================== ============================================
Field                                           Value
=============================================== ============================================
profile_idc                                     100
constraint_set0..5_flag, reserved_zero_2bits    0
level_idc                                       job's level (LEVEL_IDC register at push)
seq_parameter_set_id                            0
chroma_format_idc                               1
bit_depth_luma_minus8, bit_depth_chroma_minus8  0
qpprime_y_zero_transform_bypass_flag            0
seq_scaling_matrix_present_flag                 0
log2_max_frame_num_minus4                       0
pic_order_cnt_type                              2
max_num_ref_frames                              0
gaps_in_frame_num_value_allowed_flag            0
pic_width_in_mbs_minus1                         WM - 1
pic_height_in_map_units_minus1                  HM - 1
frame_mbs_only_flag                             1
direct_8x8_inference_flag                       1
frame_cropping_flag                             1 when W or H is not a multiple of 16
frame_crop_left_offset, frame_crop_top_offset   0
frame_crop_right_offset                         (16 * WM - W) / 2
frame_crop_bottom_offset                        (16 * HM - H) / 2
vui_parameters_present_flag                     0
=============================================== ============================================

PPS (``nal_unit_type`` 8):

=============================================== ============================================
Field                                           Value
=============================================== ============================================
pic_parameter_set_id, seq_parameter_set_id      0
entropy_coding_mode_flag                        1
bottom_field_pic_order_in_frame_present_flag    0
num_slice_groups_minus1                         0
num_ref_idx_l0/l1_default_active_minus1         0
weighted_pred_flag, weighted_bipred_idc         0
pic_init_qp_minus26, pic_init_qs_minus26        0
chroma_qp_index_offset                          job's chroma QP offset
deblocking_filter_control_present_flag          1
constrained_intra_pred_flag                     0
redundant_pic_cnt_present_flag                  0
transform_8x8_mode_flag                         1
pic_scaling_matrix_present_flag                 0
second_chroma_qp_index_offset                   job's chroma QP offset
=============================================== ============================================

Slice header (``nal_unit_type`` 5):

=============================================== ============================================
Field                                           Value
=============================================== ============================================
first_mb_in_slice                               first address of the slice
slice_type                                      7
pic_parameter_set_id                            0
frame_num                                       0 (4 bits)
idr_pic_id                                      job's ``idr_pic_id``, 0 or 1
no_output_of_prior_pics_flag                    0
long_term_reference_flag                        0
slice_qp_delta                                  slice QP - 26
disable_deblocking_filter_idc                   1 when the job disables deblocking, else 0
slice_alpha_c0_offset_div2, slice_beta_...      0, present only when the filter is enabled
=============================================== ============================================

The slice data starts with ``cabac_alignment_one_bit`` up to the byte boundary. The last bit of
the arithmetic coder's flush is the ``rbsp_stop_one_bit``, followed by zero bits to the byte
boundary.

The standard bounds the bins of a picture by its bytes (clause 7.4.2.10). When the bins of a
picture (regular, bypass and terminate) exceed ``(32 / 3) * bytes + 96 * frame_mbs``, where
``bytes`` is the sum of ``NumBytesInNALunit`` over the picture's slice NAL units before padding,
the last slice of the picture ends with ``k`` ``cabac_zero_word`` (``0x0000``) after its
alignment bits::

    k = ceil((3 * bins - 32 * bytes - 288 * frame_mbs) / 96)

Emulation prevention turns each word into three bytes in the stream (``00 00 03``), which is the
96 bits per word of the formula. The writer can produce ``k`` without a divider by subtracting 96
per word from the excess until it is no longer positive.

Rate control
------------

Rate control is on for a job with RC_ENABLE 1. The job gives the frame target ``T``
(TARGET_BITS), the initial QP ``QPJ`` (QP), the bounds ``QPMIN`` and ``QPMAX``, and the AQ strength
``s`` (0 to 7). ``T`` counts macroblock bits as defined under Bits per macroblock, summed over the
frame, so parameter sets, slice headers, alignment bits and emulation prevention bytes are not
part of it. Every QP below depends only on the source frame, the job and the exact bit counts
of earlier macroblocks, so it never depends on timing. No rule needs a divider.

Logarithm
~~~~~~~~~

``L(x)`` is a base-2 logarithm in eighths, for ``x`` of at least 1. With ``p`` the position of
the most significant one of ``x`` (``floor(log2(x))``) and ``f`` the three bits below it (bits
``p - 1`` to ``p - 3`` of ``x``, a missing bit below bit 0 counted as 0)::

    L(x) = 8 * p + f

Row QP
~~~~~~

Row ``r`` of macroblocks (``r`` from 0 to ``HM - 1``) gets the row QP ``QPR(r)``::

    QPR(0) = QPR(1) = QPJ

These two are not clipped to ``QPMIN`` and ``QPMAX``. Only the macroblock QP below is.

For ``r`` of 2 or more, ``U`` is the sum of the bits of every macroblock in rows 0 to ``r - 2``,
``b`` the sum over row ``r - 2`` alone, and ``N = HM - r + 1`` the number of rows from ``r - 1`` to
the end of the frame::

    if U >= T:      dq = 6
    elif b == 0:    dq = -6
    else:           dq = Clip3(-6, 6, (3 * (L(b * N) - L(T - U)) + 2) >> 2)
    QPR(r) = Clip3(QPMIN, QPMAX, QPR(r - 2) + dq)

``dq`` compares the bits that row ``r - 2`` would need for every remaining row with what is left
of the target, and a QP step of 6 halves the bits, so ``3/4`` of a difference in eighths of a
power of two is the step. A step is at most 6, one halving or doubling of the bits. Each row
corrects the row two above it, because the bits of row ``r - 1`` are not yet known when row
``r`` starts. ``U`` saturates at ``2^32 - 1``, which changes no result because ``T`` is below
``2^32``, and ``b`` and ``T - U`` are then below ``2^32`` too, so ``b * N`` fits in 41 bits.

The buffer model steers the frame towards ``T`` but does not bound it. On steady content of 23
macroblock rows, with targets from fixed QP 22, 32 and 42 and a start at QP 26, the frames of
even texture (ramps, noise, edges) came within 14% of ``T``. Content whose detail sits in a few
rows missed by up to 2.6 times ``T`` (``make test``, ``model_ffmpeg.target``, listed in the
reference model's document). Only the byte cap bounds a frame.

Adaptive quantization
~~~~~~~~~~~~~~~~~~~~~

With ``s`` above 0, each macroblock adds an offset to its row QP from its ``activity`` (coarse
decision) relative to a running average over the frame in raster order. With ``la = L(activity)``
when ``activity`` is at least 1 and ``la = 0`` otherwise, and the average ``avg`` (in 64ths of a
power of two) starting at ``la << 3`` on macroblock 0 of the frame::

    offset = Clip3(-6, 6, (s * (la - (avg >> 3)) + 8) >> 4)
    avg    = avg + (((la << 3) - avg) >> 4)         after the offset is taken

``avg`` is held as an unsigned number of 11 bits. At strength 4, twice the average activity adds
2 to the QP. With ``s`` of 0 the offset is 0.

Macroblock QP
~~~~~~~~~~~~~

The QP of the macroblock at row ``r``::

    QP = Clip3(QPMIN, QPMAX, QPR(r) + offset)

This is the QP that the macroblock is quantized and reconstructed with. The QP that its
``mb_qp_delta`` codes, and that the next macroblock predicts from, follows the rules under
Macroblock layer, so an Intra 8x8 macroblock whose coded block pattern is 0 keeps ``QP_pred``.
All its levels are zero, so its reconstruction is the prediction, whichever of the two values is
used.

Byte cap
--------

A job with a nonzero BYTE_CAP ``C`` guarantees that the frame puts at most ``C`` bytes into the
ring. The frame's bytes are every byte it writes: SPS and PPS, every slice NAL unit, start codes,
emulation prevention bytes and ``cabac_zero_word`` padding. Macroblocks are decided in raster
order ``n = 0 .. N - 1`` (``N`` the frame's macroblocks). Each is coded either in full, as
every rule above says, or in the reduced form. Once one macroblock of a frame is reduced,
every later macroblock of that frame is reduced too. The cap holds no state across frames.

Reduced form
~~~~~~~~~~~~

A reduced macroblock has QP 51 and is coded as Intra 16x16 with prediction mode DC (2),
chroma mode DC (0) and every luma and chroma level zero, whatever coarse decision, fine
decision and rate control chose. Its prediction is formed as for any macroblock, and its
reconstruction is that prediction. It codes ``mb_qp_delta`` as 51 minus ``QP_pred`` (wrapped as
under Macroblock layer), so the next macroblock predicts from 51, and a slice whose first
macroblock is reduced has slice QP 51. The adaptive-quantization average and the row QP are
computed as if the macroblock were not reduced (they use activities and exact bit counts only).

Count at a macroblock boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each macroblock ``j`` the encoder forms, at the end of ``j`` (after its
``end_of_slice_flag`` and, for the last macroblock of a slice, after the flush), four numbers
that depend only on the stream:

* ``P(j)`` is the number of bits of the slice data in front of the newest 0 bit. The bits are
  those the arithmetic coder has put since the slice start, followed by its
  ``bitsOutstanding`` bits written as a 0 and then 1s, which is their value unless a carry
  resolves them. The first bit dropped by ``firstBitFlag`` is not counted, and ``P(j)`` is 0
  when that bit is the newest 0. ``K(j) = floor(P(j) / 8)`` is the number of complete bytes
  of the slice data. For the last macroblock of a slice ``K(j)`` is every byte of the slice
  data, the byte holding the stop bit included. When ``bitsOutstanding`` is above 0, ``P(j)``
  is the number of bits put. Otherwise it also leaves out the last 0 put and the 1s put after
  it, because a coder that carries into the bits it has already shifted out keeps these
  pending as well. The coder drops its first bit again after the samples of an I_PCM
  macroblock, and that bit counts as a 0 placed after the samples.
* ``A(j)`` is the number of frame bytes up to and including slice data byte ``K(j) - 1`` of
  ``j``'s slice: the SPS, the PPS, every earlier slice NAL unit, this slice's start code, NAL
  header and slice header, its first ``K(j)`` data bytes, and every emulation prevention byte
  inserted before any of these. A ``03`` inserted in front of data byte ``K(j)`` belongs to the
  count of a later macroblock.
* ``T(j) = B(j) - 8 * K(j)`` when ``j`` is not the last macroblock of its slice, and 0 when it
  is, with ``B(j)`` as under Bits per macroblock: the bits of the slice through ``j`` that are
  not in the first ``K(j)`` bytes.
* ``E(j) = 3 * G(j) - 32 * X(j)``, where ``G(j)`` counts the bins (regular, bypass and
  terminate) of the frame through ``j`` and ``X(j)`` is ``A(j)`` less the SPS and PPS NAL units
  and less four bytes for the start code of each slice counted: the ``NumBytesInNALunit`` of the
  bin limit under Parameter sets and headers, over the bytes counted.

Constants
~~~~~~~~~

========= ========== ==========================================================================
Name      Value      Meaning
========= ========== ==========================================================================
``D``     16         Lag of the count, in macroblocks
``FB``    3200       Bits of a macroblock in full, ``MB_LIMIT_BITS`` under Macroblock size
``GF``    9600       Bins of a macroblock in full: at most 6,206 regular bins from the syntax
                     (Intra 8x8 with every level at the longest prefix), a bypass bin per bit,
                     and two terminate bins
``RB``    64         Bits of a reduced macroblock whose ``mb_qp_delta`` is 0: eight regular
                     bins of at most 6 bits, a terminate bin of at most 1, and the flush
``GR``    10         Bins of a reduced macroblock whose ``mb_qp_delta`` is 0
``QB``    320        Extra bits of the one reduced macroblock that codes a nonzero
                     ``mb_qp_delta`` (52 more regular bins of at most 6 bits)
``QG``    52         Extra bins of that macroblock
``HB``    20         Bytes of a slice's start code, NAL header and slice header with its
                     alignment and emulation prevention
``PS``    64         Bytes of the SPS and the PPS with their start codes
========= ========== ==========================================================================

A macroblock in full never exceeds ``FB``, whether it is sent as decided or as I_PCM, because
the rule under Macroblock size converts every coding above the limit. Its counts at the boundary
are those of the coding that stays in the stream. A regular bin adds at most 6 to ``B`` (a
renormalization after the smallest LPS range of 6), a
bypass bin exactly 1, a terminate bin 0 at most 1 and the end of a slice at most 10 with the
flush. ``n`` raw bytes get at most ``ceil(n / 2)`` emulation prevention bytes, whatever came
before them.

Decision
~~~~~~~~

Macroblocks ``n < D`` are coded in full. Macroblock ``n >= D`` is reduced when an earlier one of
the frame was, and otherwise when ``max(BX, BG) > C`` with ``j = n - D``, ``R = N - 1 - n``
macroblocks after ``n``, ``Q`` the number of slices whose first macroblock is after ``j``, and::

    LB = D * FB + R * RB + QB
    LG = D * GF + R * GR + QG
    BX = A(j) + ((3 * (T(j) + LB) + 15) >> 4) + 2 * (Q + 1) + HB * Q
    BG = A(j) + 4 * Q + 4 + ((E(j) + 3 * LG - 288 * N) >> 5)

The shift in ``BG`` is arithmetic on a signed value. ``BX`` bounds the frame's bytes without
padding if ``n`` and the ``D - 1`` macroblocks before it take ``FB`` bits and every later one is
reduced: the complete bytes counted exactly, the rest at 3/2 of its raw bytes with one byte of
rounding per slice, and the headers of the slices still to start. ``BG`` bounds the same bytes
with the ``cabac_zero_word`` padding that the bin limit can force, since a picture's slice bytes
with padding are at most ``max(X, (3 * bins - 288 * N) / 32 + 3)``. Suppose ``m`` is the last
macroblock coded in full. Its decision covered every later one as reduced, and every one up to
``m - D`` exactly, so the frame stays within ``C``. Macroblock ``m < D`` is covered by the push
floor.

Push floor
~~~~~~~~~~

A push with a nonzero BYTE_CAP is refused when ``C`` is below the floor, the decision bound
before any macroblock is coded: ``max(BX, BG)`` with ``A = PS``, ``T = 0``, ``E = 0``, ``Q`` the
job's slice count ``ceil(N / S)``, and ``D`` replaced by ``min(D, N)`` in ``LB`` and ``LG``
(``R = N - min(D, N)``). A BYTE_CAP of 0 means no cap.

The frame's report has the status FRAME_CAP_REACHED when at least one of its macroblocks was
reduced, and FRAME_COMPLETE otherwise.

Macroblock size
---------------

High profile limits a macroblock to 3,200 bits (128 + RawMbBits for 8-bit 4:2:0). Every
macroblock is first coded as decided. When that coding passes a limit, it is withdrawn and the
macroblock is sent as I_PCM whose samples are its reconstruction. A decoder reconstructs an
I_PCM macroblock as its samples, so the picture and every later prediction stay as they were.
The decision is taken on the coder's own counts, and the decisions of the loop do not change.

Counts
~~~~~~

For macroblock ``k`` as decided, from its ``mb_type`` to its ``end_of_slice_flag``:

======== =====================================================================================
Count    Definition
======== =====================================================================================
``N(k)`` Bits of the macroblock as defined under Bits per macroblock (``B`` after its
         ``end_of_slice_flag`` less ``B`` after the previous macroblock, the flush and stop
         bit included when the slice ends there)
``F(k)`` Slice data bits that become final while its bins are coded: every bit written by
         PutBit, outstanding bits included and the dropped first bit excluded (the two bits
         that a flush writes after its PutBit are not counted)
``W(k)`` ``2 R + B``, with ``R`` its regular and terminate bins and ``B`` its bypass bins
``P(k)`` ``bitsOutstanding`` in front of its ``mb_type``
======== =====================================================================================

================== ====== ===============================================================
Limit              Value  Use
================== ====== ===============================================================
``MB_LIMIT_BITS``  3200   Conversion on ``N(k)``
``MB_FINAL_LIMIT`` 16000  Conversion on ``F(k)``, ``MB_LIMIT_BITS + MB_RUN_SAFE``
``MB_LIMIT_SAFE``  1600   Largest ``W(k)`` of a macroblock whose verdict is not awaited
``MB_RUN_SAFE``    12800  Largest ``P(k)`` of a macroblock whose verdict is not awaited
================== ====== ===============================================================

Conversion
~~~~~~~~~~

Macroblock ``k`` is sent as I_PCM when ``N(k) > MB_LIMIT_BITS`` or ``F(k) > MB_FINAL_LIMIT``.
The arithmetic coder (``codILow``, ``codIRange``, ``bitsOutstanding``, ``firstBitFlag``) and
every context state then return to their values before the ``mb_type`` of ``k``, and the slice
data written since then is dropped. Both counts only grow while the bins of ``k`` are coded, so
taking the decision at the first bin that passes a limit gives the same stream.

An I_PCM macroblock is sent as follows:

1. ``mb_type`` bin 0 equal to 1, with the ``ctxIdxInc`` of any ``mb_type`` bin 0.
2. The terminate bin equal to 1, after which the coder flushes as clause 9.3.4.5 prescribes.
   The last bit of the flush is a 1.
3. ``pcm_alignment_zero_bit`` up to the byte boundary.
4. The 256 luma samples in raster order, then the 64 Cb and the 64 Cr samples in raster
   order, each the reconstructed value of the sample.
5. The coder is initialized (``codILow`` 0, ``codIRange`` 510, ``bitsOutstanding`` 0,
   ``firstBitFlag`` 1). The context states are kept.
6. ``end_of_slice_flag``, as for every macroblock.

Its bits are those of the coder up to the flush, the alignment zeros, 3,072 sample bits and the
bits of ``end_of_slice_flag``. The ``mb_type`` bin adds at most 6, the terminate bin with its
flush 10, the alignment 7 and a final ``end_of_slice_flag`` 9 (its first bit is dropped), so an
I_PCM macroblock takes at most 3,104 bits. It is never converted again, and its ``F`` is not
compared with ``MB_FINAL_LIMIT``. Note that its flush releases any outstanding bits left by
earlier macroblocks, so its ``F`` can be larger than its ``N``.

Later macroblocks
~~~~~~~~~~~~~~~~~

The syntax of later macroblocks follows the standard's rules for a neighbour of type I_PCM:

=============================================== ==============================================
Element                                         Effect of an I_PCM neighbour or predecessor
=============================================== ==============================================
``QP_pred``                                     The I_PCM macroblock has no ``mb_qp_delta``,
                                                so its QP is its ``QP_pred`` and passes on
``mb_qp_delta``                                 ``ctxIdxInc`` 0 after an I_PCM macroblock
``predIntra8x8PredMode``                        DC (2) for a neighbouring 8x8 block in an
                                                I_PCM macroblock
``mb_type`` bin 0                               ``condTermFlagN`` 1
``transform_size_8x8_flag``                     ``condTermFlagN`` 0
``intra_chroma_pred_mode``                      ``condTermFlagN`` 0
``coded_block_pattern``, luma prefix            ``condTermFlagN`` 0
``coded_block_pattern``, chroma suffix          ``condTermFlagN`` 1 for both bins
``coded_block_flag``                            ``condTermFlagN`` 1 for every block
=============================================== ==============================================

The decisions never see the conversion. The fine decision keeps the decided Intra 8x8 modes of
a converted neighbour for ``predIntra8x8PredMode`` in its mode cost, and the reconstruction is
unchanged. Only the syntax, and ``prev_intra8x8_pred_mode_flag`` and
``rem_intra8x8_pred_mode`` in it, are derived with the rules above, so the syntax can differ
from the mode cost's prediction next to an I_PCM macroblock. Rate control and the byte cap
take the bits and counts of the macroblock as it is sent.

Safe weight
~~~~~~~~~~~

The syntax unit sends the next macroblock before the verdict on macroblock ``k`` only when
``W(k) <= MB_LIMIT_SAFE`` and ``P(k) <= MB_RUN_SAFE``. Such a macroblock is never converted, so
an abort never drops a macroblock that was already sent after it. Every bit that becomes final
while ``k`` is coded was outstanding in front of it or is one of its own, so
``F(k) <= P(k) + N(k)``, and ``N(k)`` is bounded by its weight as follows.

A macroblock with ``W(k) <= MB_LIMIT_SAFE`` never passes ``MB_LIMIT_BITS``, because::

   N(k) <= 2 R + B + S * C + K

holds for every macroblock, with ``S`` = 8.7213 bits, ``C`` = 153 contexts and ``K`` = 9.9888
bits, so ``N(k) <= W(k) + 1344``. ``make bound`` proves this from the coder's tables:

* A regular bin in context state ``s`` at range ``r`` puts ``log2(r / r')`` bits, ``r'`` being
  its sub-range, plus the change of ``log2`` of the range over the macroblock, which is below
  ``log2(510 / 256)`` (the range term, under 1 bit). A bypass bin puts exactly one bit.
* For each of the 63 states and both transitions, the cost is taken at the worst
  ``codIRange`` from 256 to 510 (the bottom of each quarter for an MPS, the top for an LPS) and
  rounded up to a multiple of ``2^-24``. A longest-path search over the state machine of
  Tables 9-44 and 9-45 gives ``S``, the largest excess over 2 bits per bin of any run of bins
  of one context from any state. The search also shows that no cycle of the state machine
  gains bits against 2 per bin.
* A terminate bin of value 0 costs under 2 bits. A terminate bin of value 1 with its flush
  costs at most ``log2(510 / 2) + 3`` bits, which is 8.9944 above its 2 bits, and with the
  range term gives ``K``.
* ``C`` is the largest number of distinct regular contexts one macroblock can use: 153 for
  Intra 16x16 and 108 for Intra 8x8, counted from the binarizations above.

The same run checks that ``MB_LIMIT_SAFE + S * C + K`` is at most ``MB_LIMIT_BITS`` and that
``MB_RUN_SAFE + MB_LIMIT_SAFE + S * C + K`` is at most ``MB_FINAL_LIMIT``, and fails otherwise.
A macroblock within both safe limits thus has ``N(k) <= 2944`` and ``F(k) <= 15744``.

The coder holds the output of a macroblock until its verdict. A committed macroblock has
``F(k) <= MB_FINAL_LIMIT``, and the descriptor that passes the limit in an aborted one is
dropped, so the hold must take ``MB_LIMIT_BITS`` of the macroblock's own bits plus the
``MB_RUN_SAFE`` bits of the longest run that can become final in a macroblock that is not
awaited, which is ``MB_FINAL_LIMIT``. The flush of an I_PCM macroblock releases whatever run is
in front of it, which has no bound, and that macroblock is never converted, so its output is
not held.
