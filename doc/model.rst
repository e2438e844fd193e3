Reference model
===============

``alr_model`` is the transaction-level model of the encoder, written in C from the Encoding
rules. For every job it produces the Annex B stream, the reconstruction and the traces against
which the unit testbenches check the design. Each frame of the input file is one job. Nothing
is carried from one job to the next except ``idr_pic_id``, which alternates as it does between
jobs with no abort between them, so a run of N frames gives the same output as N runs of one
frame with the matching ``idr_pic_id``.

Macroblocks are coded in raster order. Every decision depends only on the source and on
committed neighbours, so the model has no notion of the issue order of the reconstruction
loop. The reconstruction is the picture a decoder produces before the deblocking filter.

============== ==================================================================================
Source         Contents
============== ==================================================================================
main.c         Command line, source padding, parameter sets, slice headers, slice loop, byte
               cap counts and decision, macroblock size and I_PCM conversion, traces
encode.c       Coarse decision, fine decision, chroma mode, reconstruction, exhaustive search,
               reduced form
rc.c           Macroblock QP: fixed, from a QP file, or from rate control
predict.c      Intra 8x8 reference filtering and prediction, Intra 16x16 and chroma prediction
transform.c    Forward and inverse transforms, quantization, scaling, SATD, scans, lambda table
syntax.c       Macroblock layer, I_PCM macroblocks, residual blocks, binarization and context
               index selection
cabac.c        Arithmetic coder, termination, I_PCM samples, bit count and bin trace
cabac_tables.c Context initialization values (m, n) of I slices for ctxIdx 0 to 459
bitstream.c    Bit writer, Exp-Golomb codes, NAL units and emulation prevention
============== ==================================================================================

Building and running
--------------------

``make model BUILD=build/model`` builds ``build/model/model/alr_model`` with gcc (C11, ``-O2``).
``make test`` builds it before the tests run.

::

   alr_model --width W --height H --qp Q --slice-mbs S [options] --in SRC.nv12 --out STREAM.264

============================= ======= ========================================================
Option                        Default Meaning
============================= ======= ========================================================
``--width W``, ``--height H``         Frame size in pixels, both even
``--qp Q``                            QP field of the job (QPJ), 0 to 51
``--slice-mbs S``                     Slice size in macroblocks, at least 1
``--rc-enable 0|1``           0       RC_ENABLE, 1 turns rate control on
``--target-bits T``           0       TARGET_BITS, 0 to 2^32 - 1
``--qp-min Q``                0       QP_MIN, 0 to 63 (at most ``--qp-max`` with rate control)
``--qp-max Q``                51      QP_MAX, 0 to 63 (at most 51 with rate control)
``--aq-strength S``           0       AQ_STRENGTH, 0 to 7
``--qp-file QPS.txt``                 QP of every macroblock from a file, instead of QPJ
``--chroma-offset C``         0       ``chroma_qp_index_offset``, -12 to 12
``--deblock-disable 0|1``     0       1 sets ``disable_deblocking_filter_idc`` to 1
``--level L``                 62      ``level_idc`` of the SPS (the reset value of LEVEL_IDC)
``--idr-pic-id 0|1``          0       ``idr_pic_id`` of the first frame
``--cabac-zero-words 0|1``    1       Pad pictures that exceed the bin count bound (see below)
``--byte-cap C``              0       BYTE_CAP, 0 to 2^32 - 1, 0 for no cap (see Byte cap)
``--print-floor``             off     Print the push floor of the job and exit without coding
``--exhaustive``              off     Exhaustive mode search instead of the two decisions
``--limit LIST``              none    Search with the listed coarse-stage limits (see below)
``--in SRC.nv12``                     Source frames
``--frames N``                all     Number of frames to code
``--out STREAM.264``                  Annex B stream
``--recon RECON.yuv``                 Reconstruction cropped to W x H
``--recon-padded RECONP.yuv``         Reconstruction at the coded size
``--trace DIR``                       Trace folder, created when missing
``--mb-report FILE``                  One line per macroblock on its size (see Macroblock size)
============================= ======= ========================================================

The job options take the values of the job registers of the same names (see the interface
manual), and the model refuses a combination that a push refuses. Without ``--rc-enable 1`` or
``--qp-file`` every macroblock uses QPJ.

A QP file holds decimal QPs from 0 to 51 separated by white space, one per macroblock in raster
order, either for one frame, which then applies to every frame, or for every frame in turn. It
cannot be combined with rate control. QPJ still sets the lambda of the coarse decision, as it
does in the design. The file lets a test drive any QP pattern through ``mb_qp_delta``, the slice
QP and ``QP_pred``.

SRC.nv12 holds N frames of NV12 with a stride equal to the width: W x H luma bytes, then
W x H / 2 bytes of interleaved Cb, Cr pairs. Both reconstruction files are planar I420 (Y, then
Cb, then Cr, the layout of ``ffmpeg -f rawvideo -pix_fmt yuv420p``), one picture per frame.

For every frame the model prints one line on standard output::

   frame 0 idr_pic_id 0 bytes 2697 bins 35386 zero_words 0 psnr_y 51.476 reduced 0 status 0 pcm 0

``bytes`` counts the frame's part of the stream (start codes, SPS, PPS, slices and padding),
``bins`` every regular, bypass and terminate bin of the frame, ``zero_words`` the
``cabac_zero_word`` count appended to the frame, and ``psnr_y`` compares the cropped luma
reconstruction with the source (99 when they are equal). ``reduced`` counts the macroblocks
coded in the reduced form of the byte cap, and ``status`` is the report status that the frame
must get (0 for FRAME_COMPLETE, 1 for FRAME_CAP_REACHED). ``pcm`` counts the macroblocks sent
as I_PCM.

=========== ================================================================================
Exit status Meaning
=========== ================================================================================
0           Success
1           Invalid value, file error or lack of memory
2           Malformed command line
3           Byte cap below the push floor, the job is refused as a push would be
4           A bound that the byte cap relies on does not hold (see Byte cap)
5           A check of the macroblock size fails (see Macroblock size)
=========== ================================================================================

Bin count bound
~~~~~~~~~~~~~~~

The standard (clause 7.4.2.10) requires the bins of a picture not to exceed
(32 / 3) x NumBytesInVclNALunits + (RawMbBits x PicSizeInMbs) / 32, where RawMbBits is 3,072
for 8-bit 4:2:0. Noise, checkerboards and other fine texture exceed it, mostly at low QP. The
model then appends the smallest number ``k`` of ``cabac_zero_word`` (0x0000) to the last slice
of the picture that meets the bound::

   k = ceil((3 * bins - 32 * bytes - 288 * frame_mbs) / 96)

``bytes`` is the sum of NumBytesInNALunit over the picture's slices before padding (the NAL
header and emulation prevention bytes included, start codes excluded). Each word adds three
bytes to the NAL unit, because emulation prevention turns the trailing zeros into
``00 00 03`` groups and a final 0x03 follows the last word. With ``--cabac-zero-words 0`` the
padding is left out.

Traces
------

With ``--trace DIR`` the model writes these files for every frame ``f`` (counted from 0 within
the run) and every slice ``k`` of that frame:

=================== =============================================================================
File                Contents
=================== =============================================================================
``mb_f.txt``        One line per macroblock with its position, decisions and costs
``coef_f.txt``      One line per macroblock with its levels in the coefficient buffer layout
``bins_f.txt``      Every bin in coding order, with slice and macroblock markers
``slice_f_k.bin``   The CABAC data of slice ``k`` alone
``rows_f.txt``      One line per macroblock row: row, row QP, ``dq`` and the row's bits
``cap_f.txt``       One line per macroblock: ``mb_addr``, ``A``, ``T``, ``E`` and 1 when reduced
=================== =============================================================================

Every line of the text files is a list of decimal integers separated by single spaces, in
macroblock address order.

Macroblock trace
~~~~~~~~~~~~~~~~

A line of ``mb_f.txt`` has 105 fields. ``b`` is the 8x8 block (0 to 3), ``r`` the candidate
rank (0 to 3) and ``m`` the mode number.

========= ====================== =================================================================
Field     Name                   Value
========= ====================== =================================================================
0         mb_addr                Macroblock address
1, 2      mb_x, mb_y             Position in macroblocks
3 to 6    avail_a to avail_d     Availability of macroblocks A, B, C and D
7, 8      first_in_slice,        1 for the first and for the last macroblock of the slice
          last_in_slice
9         qp                     QP the macroblock is quantized with
10        i16                    1 for Intra 16x16, 0 for Intra 8x8
11        i16_mode               Intra 16x16 mode of the coarse decision
12 to 15  cand_count[b]          Number of candidates of block ``b``
16 to 31  cand_mode[b][r]        Field 16 + 4b + r, 15 where unused
32        activity               Macroblock activity
33 to 36  final_mode[b]          Intra 8x8 mode of block ``b``, 15 for Intra 16x16
37 to 40  prev_flag[b]           ``prev_intra8x8_pred_mode_flag`` of the mode cost, 0 for
                                 Intra 16x16
41 to 44  rem_mode[b]            ``rem_intra8x8_pred_mode`` of the mode cost, 0 where not sent
45        chroma_mode            ``intra_chroma_pred_mode``
46        cbp_luma               ``CodedBlockPatternLuma``
47        cbp_chroma             ``CodedBlockPatternChroma``
48        bits                   Bits of the macroblock as it is sent, as the Encoding rules
                                 define them
49 to 52  sad16[m]               SAD16 of the coarse decision, -1 where unavailable
53 to 88  sad8[b][m]             Field 53 + 9b + m, SAD8 of the coarse decision, -1 where
                                 unavailable
89 to 104 cost[b][r]             Field 89 + 4b + r, fine-decision cost of candidate ``r``, -1
                                 where unused and for Intra 16x16
========= ====================== =================================================================

The coarse decision produces the Intra 16x16 mode and the candidates of all four blocks for
every macroblock, whichever block size it then chooses, and fields 11 to 31 always hold them,
except for a reduced macroblock, whose fields 9 to 11 hold QP 51, Intra 16x16 and mode 2.
Fields 9 to 47 of a macroblock sent as I_PCM hold its decided coding. Fields 37 to 44 are the
predictions of the mode cost, which keep the decided modes of a converted neighbour, so the
flag and remainder in the stream differ from them next to an I_PCM macroblock.
The Encoding rules define the candidates for Intra 8x8 only, so a comparison against an
Intra 16x16 macroblock should leave them out. In exhaustive mode the costs are -1 and
``i16_mode`` is the mode used when Intra 16x16 is chosen.

Coefficient trace
~~~~~~~~~~~~~~~~~

A line of ``coef_f.txt`` holds ``mb_addr``, 256 luma levels and 128 chroma levels (385 fields),
zero where nothing is coded. Indexes count from the first luma level.

=============== ======================== ========================================================
Part            Index                    Level
=============== ======================== ========================================================
Intra 8x8 luma  ``64 * block + k``       Scan position ``k`` of the 8x8 block
Intra 16x16     ``16 * blk4x4 + k``      ``k`` = 1 to 15, AC level at scan position ``k`` of
luma                                     4x4 block ``blk4x4`` (``luma4x4BlkIdx`` order),
                                         ``k`` = 0, DC list entry ``blk4x4``
Chroma          ``256 + 64 * plane``     ``k`` = 1 to 15, AC level at scan position ``k`` of
                ``+ 16 * blk + k``       block ``blk``, ``k`` = 0, DC list entry ``blk`` of the
                                         plane (Cb plane 0, Cr plane 1)
=============== ======================== ========================================================

Bin trace
~~~~~~~~~

``bins_f.txt`` has one item per line.

==================================================== ============================================
Item                                                 Meaning
==================================================== ============================================
``S first_mb slice_qp first_in_frame last_in_frame`` Start of a slice, after the context
                                                     initialization
``R ctxIdx bin``                                     Regular bin
``B bin``                                            Bypass bin
``T bin``                                            Terminate bin (``end_of_slice_flag`` and the
                                                     second bin of an Intra 16x16 or I_PCM
                                                     ``mb_type``)
``P s0 s1 .. s383``                                  The 384 samples of an I_PCM macroblock,
                                                     after the flush of its ``mb_type`` and
                                                     before the coder restarts
``r ctxIdx bin``, ``b bin``, ``t bin``               A bin of a withdrawn coding
``A mb_addr``                                        The coding of the macroblock since its
                                                     ``mb_type`` is withdrawn, and the coder and
                                                     contexts return to their state before it
``M mb_addr bits``                                   End of a macroblock, after its
                                                     ``end_of_slice_flag`` (after the flush for
                                                     the last macroblock of the slice)
``E``                                                End of the slice
==================================================== ============================================

The upper-case items alone replay the stream. A converted macroblock appears as its withdrawn
coding in lower case up to its ``end_of_slice_flag``, then ``A``, then the bins of the I_PCM
coding with its ``P`` item, then ``M``.

Slice data
~~~~~~~~~~

``slice_f_k.bin`` contains the bytes that the arithmetic coder writes for slice ``k``, from the
first bit after ``cabac_alignment_one_bit`` to the byte that holds ``rbsp_stop_one_bit``,
completed with zero bits. It has no emulation prevention and no ``cabac_zero_word``. Its length
in bytes is the sum of the ``bits`` of the slice's macroblocks divided by 8 and rounded up.

Exhaustive search
-----------------

With ``--exhaustive`` the two luma decisions are replaced by a full search on reconstructed
neighbours. Every available Intra 8x8 mode of every block is evaluated with the fine-decision
cost (SATD plus lambda(QP) times 1 or 4 mode bits), and the cheapest is reconstructed before the
next block. Every available Intra 16x16 mode is evaluated with the sum of the 8x8 SATDs of its
four blocks plus lambda(QP) times one mode bit. Intra 16x16 is chosen when its best cost is at
most the sum of the four block costs. The chroma mode, quantization and syntax are those of the
normal mode, and the stream decodes to the reconstruction exactly as in the normal mode.

``--limit`` runs the same search with some of the design's coarse-stage limits put back, so that
the cost of each can be measured on its own. ``LIST`` is ``none`` or a comma-separated list of
the names below. With all five the stream equals that of the normal mode bit for bit.

=========== =====================================================================================
Limit       Effect
=========== =====================================================================================
``size``    The block size is chosen from the coarse costs, by the rule of the encoding rules when
            ``sad`` is also given, otherwise by ``best16 <= sum8`` on the coarse costs
``four``    Only the four 8x8 modes with the lowest coarse cost reach the fine decision, in that
            order
``mode16``  The Intra 16x16 mode is the one with the lowest coarse cost
``source``  The coarse costs use source pixels for the left and internal references
``sad``     The coarse cost is SAD without mode bits
=========== =====================================================================================

Without ``sad`` the coarse cost is the fine-decision cost (SATD plus ``lambda(QP)`` times the
mode bits, one bit for Intra 16x16). Without ``source`` the coarse costs of a block are taken on
the reconstruction of the Intra 8x8 search, block by block. A limit acts only through the three
choices (``size``, ``four``, ``mode16``), so ``source`` and ``sad`` alone change nothing. Lambda,
the mode-bit estimate of the fine decision, the quantizer and the chroma decision are the same
functions on both sides.

Macroblock QP
-------------

``rc.c`` gives every macroblock its QP in raster order, after the coarse decision has produced
its activity and before the fine decision, which already uses that QP for its lambda. With
``--qp-file`` the QP is read from the list, without rate control it is QPJ, and with
``--rc-enable 1`` it follows the section Rate control of the Encoding rules. The slice loop
writes the slice header and initializes the contexts only once the slice's first macroblock has
its QP, because that QP is the slice QP. ``mb_qp_delta`` and ``QP_pred`` then follow the
Macroblock layer rules, so an Intra 8x8 macroblock whose coded block pattern is 0 sends nothing
and passes ``QP_pred`` on to the next macroblock.

Rate control adds each macroblock's bits to its row as soon as the macroblock is coded. The row
QP of row ``r`` is formed when its first macroblock asks for a QP, from the exact bits of rows 0
to ``r - 2``, and the model stops with an error if any of those bits are missing. Nothing in the
model depends on when a count would arrive in the design. ``rows_f.txt`` records the row QP
``QPR(r)``, the step ``dq`` (0 for rows 0 and 1) and the bits of every row.

The same functions are compiled into the rate-control unit test through DPI-C, where they give
the expected QP of every macroblock (see ``dv/unit/rc``).

Readings of the rules
~~~~~~~~~~~~~~~~~~~~~

Two points of the Rate control rules are settled as follows in the model:

* Adaptive quantization applies only with RC_ENABLE 1. With RC_ENABLE 0 every macroblock uses
  QPJ whatever AQ_STRENGTH holds, as the section Quantization parameters states.
* ``U`` is held in 64 bits. The rules let it saturate at 2^32 - 1, which gives the same steps
  because ``T`` is below 2^32.

Macroblock size
---------------

Every macroblock is coded as decided, and its counts ``N``, ``F`` and ``W`` are taken from the
model's own coder as the Macroblock size section of the Encoding rules defines them. When
``N`` or ``F`` passes its limit, the coder (with its contexts and bin counts) is copied back
from its state before the macroblock's ``mb_type``, the slice data is cut back to its length
then, and the macroblock is coded again as I_PCM of its reconstruction. The reconstruction, the
decisions and the records that later decisions read are those of the macroblock as decided, and
the syntax reads the ``pcm`` mark of a neighbour for the rules under Later macroblocks. The
exhaustive search and every ``--limit`` run apply the same rule.

The model stops with exit status 5 and names the frame and macroblock when any macroblock
fails one of these checks:

* ``N`` of the macroblock as sent is above ``MB_LIMIT_BITS``.
* ``N - W`` of the macroblock as decided is above ``MB_LIMIT_BITS - MB_LIMIT_SAFE``.
* A converted macroblock has ``W`` of at most ``MB_LIMIT_SAFE`` and ``P`` of at most
  ``MB_RUN_SAFE``, so its verdict would not have been awaited.
* ``F`` of the macroblock as decided is above ``P + N``.

The second check is weaker than the bound that ``make bound`` proves (``N <= W + 1344``). The
third covers conversions on ``N`` and on ``F``, and the fourth is the step from that bound to
``F``. The model stops with exit
status 1 when ``prev_intra8x8_pred_mode_flag`` of the syntax differs from that of the mode cost
while no neighbour is I_PCM.

Macroblock report
~~~~~~~~~~~~~~~~~

``--mb-report FILE`` writes one line per macroblock, in coding order, for every frame of the
run. A line holds eight decimal integers separated by single spaces:

===== ================ ===========================================================================
Field Name             Value
===== ================ ===========================================================================
0     frame            Frame index within the run, from 0
1     mb_addr          Macroblock address
2     pcm              1 when the macroblock was converted to I_PCM, else 0
3     bits             ``N`` of the macroblock as it is in the stream
4     weight           ``W = 2 R + B`` of the macroblock as decided, before any conversion
                       (``R`` regular and terminate bins, ``B`` bypass bins, its
                       ``end_of_slice_flag`` included)
5     rc_bits          Bits reported to rate control, always equal to ``bits``
6     decided_bits     ``N`` of the macroblock as decided, equal to ``bits`` when ``pcm`` is 0
7     decided_final    ``F`` of the macroblock as decided
===== ================ ===========================================================================

For a converted macroblock the weight and both decided counts are those of the coding that was
withdrawn, so a check of the design can compare them with the abort. A reduced macroblock of the
byte cap is reported like any other and is never converted.

Byte cap
--------

With ``--byte-cap C`` above 0 the model codes every frame under the Byte cap section of the
Encoding rules. Before any frame it computes the push floor from the frame size and slice count
and stops with exit status 3 when ``C`` is below it. ``--print-floor`` prints the floor
(``floor 13663`` for 176x144 in one slice) so that a test can set a cap at the floor or one
byte below it.

The counts are taken from the model's own coder and escaper at the end of every macroblock,
after its ``end_of_slice_flag`` and, for the last macroblock of a slice, after the flush:

=========== ====================================================================================
Count       Source
=========== ====================================================================================
``P``       Every bit of the slice data writer while the coder holds outstanding bits, since the
            first of them is a 0 until a carry comes. Otherwise the written bits in front of the
            newest 0 written, or 0 when none has been written (the first bit, a 0, is never
            written).
``K``       ``P`` divided by 8 and rounded down, or every byte of the slice data after the flush
``A``       Bytes of the SPS, the PPS and the earlier slice NAL units, four start-code bytes,
            the NAL header, the slice header, ``K`` data bytes and the emulation prevention
            bytes counted so far in the slice
``T``       ``B`` (Bits per macroblock) less ``8 * K``, 0 after the flush
``E``       ``3 * G - 32 * X``, with ``G`` the coder's bin count of the frame
=========== ====================================================================================

The escaper keeps the count of zero bytes across the boundary between the slice header and the
slice data, and takes the data bytes up to ``K`` only, so ``A`` never depends on bits that a
later macroblock can still change. At the end of every slice the model checks ``A`` of the
last macroblock against the size of the NAL unit that it writes, and stops with exit status 4
when they differ.

Macroblock ``n`` is decided before its coarse decision runs, from the count of ``n - 16``. A
reduced macroblock still goes through the coarse decision and asks rate control for its QP,
so that the activity average and the row QP run on unchanged, and its exact bits are added to
its row. Its prediction is then formed with Intra 16x16 DC and chroma DC on the reconstruction,
the prediction is its reconstruction, and the slice loop codes ``mb_qp_delta`` as
``51 - QP_pred`` like any other Intra 16x16 macroblock.

The model stops with exit status 4 and a message naming the frame and macroblock when one of
these bounds fails. The first two are checked on every frame, the others on every frame of a
capped job.

=============================================================== ===============================
Bound                                                           Limit
=============================================================== ===============================
SPS and PPS with their start codes                              ``PS`` bytes
Start code, NAL header and slice header of every slice, with    ``HB`` bytes
its emulation prevention
Bits of a macroblock in full                                    ``FB``
Bins of a macroblock in full                                    ``GF``
Regular bins of a macroblock in full                            6,206
Bits of a reduced macroblock                                    ``RB``, or ``RB + QB`` with a
                                                                nonzero ``mb_qp_delta``
Bins of a reduced macroblock                                    ``GR``, or ``GR + QG`` with a
                                                                nonzero ``mb_qp_delta``
Bytes of the frame                                              ``C``
=============================================================== ===============================

The bits of a macroblock in full never pass ``FB``, because a macroblock above 3,200 bits is
sent as I_PCM (see Macroblock size). After the samples of an I_PCM macroblock the coder drops
its first bit again, and ``P`` then counts every bit written so far, as if the dropped 0
followed the samples.

Macroblock size runs
--------------------

The ``pcm`` variant (``JOBS=2 TESTS='^model_ffmpeg\.pcm$' make test``) runs every line of
``dv/tests/cases/model_pcm.txt`` twice, with deblocking disabled and enabled, with the trace and
the macroblock report. A line gives the content, the size, the number of frames, the slice size
(0 for one slice per frame) and the QP, and optionally requirements: ``all`` or ``none`` of the
macroblocks converted, or a converted macroblock ``first``, ``middle`` or ``last`` in its slice.

=============== ==============================================================================
Check           Rule
=============== ==============================================================================
Decoding        ffmpeg decodes both streams without error under ``-err_detect explode``, and
                the stream with deblocking disabled to the reconstruction byte for byte
Parse           ffmpeg's macroblock map (``-debug mb_type+qp``) of the stream with deblocking
                disabled shows I_PCM exactly where the report does, the type of every other
                macroblock as traced, and its QP as the ``QP_pred`` rules give with I_PCM
                (ffmpeg shows QP 0 for an I_PCM macroblock)
Recount         A second arithmetic coder (that of the top-level scripts) replays the bin trace
                with its withdrawn bins and recounts ``N``, ``F`` and ``W`` of every macroblock
                as decided and ``N`` as sent. Every report line and ``M`` item must equal the
                recount, and the coder's slice data must equal the model's.
Decision        A macroblock is sent as I_PCM exactly when its ``N`` as decided is above 3,200
                or its ``F`` above 16,000
Limits          ``N`` as sent is at most 3,200, and a converted macroblock has ``W`` above
                1,600
Samples         The samples of every ``P`` item equal the reconstruction at the coded size
=============== ==============================================================================

The recount takes the bins from the trace. It checks the counts, the decision and the I_PCM
coding, but not that the withdrawn bins are the right syntax of the decided macroblock. They
come from the same function that codes every macroblock that stays in the stream, which ffmpeg
decodes. ``N`` is not recounted from ffmpeg's own parse, because the ffmpeg command line
reports no bit positions.

The cases cover uniform and Gaussian noise at QP 0, 6, 12, 18 and 22, sizes from 50x38 to
352x288, slices of one macroblock, of a few and of the whole frame, two frames in one run,
frames in which every macroblock converts and converted macroblocks first, in the middle and
last in a slice. The last run gave a largest ``N`` as sent of 3,200 (uniform noise at QP 18 in
slices of one macroblock, not converted) and 3,104 for an I_PCM macroblock.

No case converts on ``F``. A macroblock of at most 3,200 bits passes 16,000 final bits only
when its bins release a run of about 12,800 outstanding bits left by earlier macroblocks, and no
content is known to produce such a run, so that path of the decision is not exercised.

The same variant runs every plain line of ``dv/tests/cases/model_ffmpeg.txt`` at QP 0, 6, 12
and 22 with deblocking disabled, decodes each stream with ffmpeg against the reconstruction
and prints the figures below. A decoding failure fails the run. Converted macroblocks against
all macroblocks, by content:

=========== ========== ========== ========== ==========
Content     QP 0       QP 6       QP 12      QP 22
=========== ========== ========== ========== ==========
uniform     34/41      29/41      25/41      1/41
gaussian    22/22      22/22      0/22       0/22
quadrants   24/115     24/115     24/115     0/115
testsrc2    196/8428   26/8428    0/8428     0/8428
mandelbrot  5/22       1/22       0/22       0/22
checker     4/38       0/38       0/38       0/38
others      0/621      0/621      0/621      0/621
=========== ========== ========== ========== ==========

The one macroblock at QP 22 is a 16x16 frame of uniform noise in its own slice, whose contexts
start unadapted. Over all 32 cases:

==== =========== ======= ============== ============ ============ =======
QP   Converted   Max N   Max W of an    Bits as sent Bits as      PSNR Y
                         unconverted                 decided
==== =========== ======= ============== ============ ============ =======
0    285/9144    3189    12033          2,432,850    2,658,231    78.205
6    102/9144    3200    11180          2,055,797    2,134,451    71.007
12   49/9144     3154    10241          1,667,105    1,693,075    61.536
22   1/9144      3097    7561           1,086,460    1,086,692    54.567
==== =========== ======= ============== ============ ============ =======

The bits as decided add up ``N`` of every macroblock before any conversion. They are close to
what the frames would take without the rule, but not equal to it, because the contexts after a
converted macroblock are those from before it. PSNR Y does not change with the rule, because
the reconstruction does not. This was also checked once outside the test suite, against the
model without the rule on the same 32 cases with deblocking disabled and no padding: the
reconstructions were identical byte for byte, and the streams took 325,032 bytes without the
rule and 307,174 with it at QP 0, and 212,232 and 211,130 at QP 12.

Note that ``W`` of most macroblocks is far above ``MB_LIMIT_SAFE``. At QP 22 every macroblock of
the noise cases and 20 of the 99 of ``testsrc2`` at 176x144 are above it (column ``W>1600`` of
the first table of the variant), so the wait for the verdict is common at low QP.

Test content
------------

``dv/scripts/gen_content.py`` writes NV12 files with a stride equal to the width into a build
folder::

   dv/scripts/gen_content.py --out build/model/content testsrc2:176x144 uniform:50x38:2

Each item is ``CONTENT:WxH[:FRAMES]``, and the file is named ``CONTENT_WxH_FRAMES.nv12``. A file
that already has the right size is kept. The NumPy patterns use fixed seeds, and ``--list``
prints the content names.

=================== =============================================================================
Content             Luma
=================== =============================================================================
``hramp``           Horizontal ramp from 0 to 255, shifted by 3 per frame
``vramp``           Vertical ramp, shifted by 3 per frame
``diagonal``        Diagonal gradient
``uniform``         Uniform noise over 0 to 255
``gaussian``        Gaussian noise, mean 128, standard deviation 48
``edges``           Random rectangles of five levels over a dark field
``checker``         Checkerboard of 16 and 235, cells of 2, 5 or 8 pixels by frame
``flat0``,          Flat fields at 0, 128 and 255
``flat128``,
``flat255``
``quadrants``       Diagonal gradient, noise, checkerboard and a flat field, one per quadrant
``corner``          Flat field at 128 with uniform noise in the top-left macroblock
``testsrc2``,       ffmpeg lavfi sources at 25 frames per second, converted with
``smptebars``,      ``-pix_fmt nv12 -f rawvideo``
``mandelbrot``,
``rgbtestsrc``
=================== =============================================================================

The chroma planes of the NumPy patterns carry other patterns of the same set, so that every
chroma mode is exercised.

Acceptance against ffmpeg
-------------------------

The ``default`` variant of the unit test ``model_ffmpeg``
(``make test BUILD=build/model TESTS='^model_ffmpeg\.default'``) runs every plain line of
``dv/tests/cases/model_ffmpeg.txt`` at QP 12, 22, 27, 37 and 51, with deblocking
disabled and enabled. A line gives the content, the size, the number of frames, the slice size
(0 for one slice per frame), the chroma QP offset and the case set (``fit`` or ``check``, see
Coding efficiency). The cases cover every content, sizes from
16x16 to 1920x1080 including sizes that are not multiples of 16 (50x38 and 1928x8), slices of
one macroblock, of a few and of the whole frame, and chroma offsets of -12, 0 and 12. The
``prepare`` script does the work in parallel and writes ``result.txt``, which the testbench
``tb_model_ffmpeg`` reads.

===================== ===========================================================================
Run                   Check
===================== ===========================================================================
Deblocking disabled   ``ffmpeg -v error -i s.264 -f rawvideo -pix_fmt yuv420p out.yuv`` reports
                      nothing and ``out.yuv`` equals RECON.yuv byte for byte
Deblocking enabled    The same decode reports nothing and gives frames x W x H x 3/2 bytes
Both                  ``ffmpeg -err_detect explode`` decodes the stream without error
Both, frames up to    Trace line and field counts, slice data length against the traced bits,
176x144               slice data equal to the end of the slice NAL payload after emulation
                      prevention is removed, and the bin count bound
Deblocking disabled   The ``--exhaustive`` stream decodes to its own reconstruction
===================== ===========================================================================

A failing run is reported with its first differing sample (frame, plane, position, model value
and ffmpeg value). The table that the script prints has one row per case and QP.

=========== ==========================================================================
Column      Value
=========== ==========================================================================
bytes       Stream size with deblocking disabled, padding included
psnr_y      PSNR Y of the reconstruction against the source, averaged over frames
bins/mb     Bins per macroblock
ms          Wall time of the model run
xbits%      Bits above the exhaustive search at the same QP, padding excluded
xloss       PSNR Y of the exhaustive search minus that of the normal mode, in dB
result      ``ok``, or the failure of either deblocking setting
=========== ==========================================================================

A summary per QP follows, with the total bytes of both modes over all cases (padding excluded)
and the mean loss. It is printed for information. The targets are checked by the efficiency
variant below.

Coding efficiency
-----------------

The efficiency variant (``JOBS=2 TESTS='^model_ffmpeg\.efficiency$' make test``) runs every case
at every test QP with deblocking disabled and without padding, in the normal mode, in the
exhaustive search and with the limit sets of the table below. The figures of a QP are taken over
all frames of the cases at that QP. The bit figure is the total stream size of a mode over the
exhaustive search's total, less one, and the loss is the mean over the cases of the exhaustive
search's PSNR Y minus that of the mode. A negative figure means the mode did better than the
search. The variant fails when the chroma reconstruction of any row differs from that of the
exhaustive search, when the run with all five limits differs from the normal stream, or when
the normal mode spends more than 3% more bits or loses more than 0.1 dB at any QP over all cases.

Every case belongs to one of two sets in the case file. The constants of the block-size rule were
chosen on the ``fit`` set (15 cases) and are reported on the ``check`` set (17 cases) as well.

The table gives, for each QP, the bits above the exhaustive search in percent and the PSNR Y
loss in dB, over all 32 cases. The first rows put back one limit, or the reference and cost of
all three choices, and the last rows lift one limit from the design.

========== =================== ============= ============= ============= ============= ==============
Row        Limits              QP 12         QP 22         QP 27         QP 37         QP 51
========== =================== ============= ============= ============= ============= ==============
design     all five            -0.18 -0.137  -0.18 -0.057  -0.56 -0.086  0.82 -0.112   1.36 0.067
size       size,source,sad     -0.42 -0.198  -0.50 -0.171  -1.01 -0.128  0.07 -0.220   -0.39 0.039
four       four,source,sad     -0.29 -0.027  -0.37 0.008   -0.32 -0.029  -0.01 -0.028  0.12 -0.046
mode16     mode16,source,sad   0.06 0.000    0.09 0.036    0.74 0.026    0.31 0.052    1.44 0.048
source     size,four,mode16,   0.05 0.009    0.08 0.044    0.18 0.221    0.25 0.315    1.44 0.416
           source
sad        size,four,mode16,   -0.24 -0.144  -0.26 -0.086  0.03 -0.089   0.70 0.021    0.81 0.047
           sad
no-size    four,mode16,        0.16 0.006    0.13 0.067    0.82 0.030    0.61 0.052    1.70 -0.029
           source,sad
no-four    size,mode16,        -0.32 -0.153  -0.31 -0.094  -0.69 -0.095  0.65 -0.135   1.23 0.105
           source,sad
no-mode16  size,four,          -0.28 -0.183  -0.37 -0.134  -0.89 -0.119  0.26 -0.199   -0.36 0.003
           source,sad
========== =================== ============= ============= ============= ============= ==============

The chroma reconstruction was equal to that of the exhaustive search in every run, so the chroma
decision does not differ between the two sides. Lambda and the mode-bit estimate of the fine
decision are shared with the exhaustive search and cost nothing against it on their own.
Checkerboards and flat fields are the cases most sensitive to the block-size rule, because SAD
and SATD rank a periodic residual very differently and because the source references of the
internal 8x8 blocks hide the reconstruction error of the block they come from.

The design against the exhaustive search by case set:

===== ===== ============= ============= ============= ============= =============
Set   Cases QP 12         QP 22         QP 27         QP 37         QP 51
===== ===== ============= ============= ============= ============= =============
all   32    -0.18 -0.137  -0.18 -0.057  -0.56 -0.086  0.82 -0.112   1.36 0.067
fit   15    -1.55 0.022   -2.45 0.037   -2.97 -0.053  -2.52 -0.145  -1.55 -0.099
check 17    0.16 -0.277   0.41 -0.140   0.12 -0.114   2.03 -0.084   2.35 0.213
===== ===== ============= ============= ============= ============= =============

The Macroblock size rule applies to both sides. It converted 49 macroblocks of the design and 51
of the exhaustive search at QP 12, one of each at QP 22 and none above. On macroblock bits the
design is 0.18% below the search as sent and 0.04% below it as decided at QP 12, and the two
figures are equal at the other QPs:

=== ======= ======= ====================== ======================
QP  Sent    Decided I_PCM of the design    I_PCM of the search
=== ======= ======= ====================== ======================
12  -0.18   -0.04   49                     51
22  -0.20   -0.20   1                      1
27  -0.65   -0.65   0                      0
37  0.86    0.86    0                      0
51  1.55    1.55    0                      0
=== ======= ======= ====================== ======================

Both targets are met over all cases at every QP. On the check set alone the loss at QP 51 is
0.213 dB, above 0.1 dB. It comes from several small frames that each lose 0.4 to 0.6 dB (both
vertical ramps, the three small ``testsrc2`` frames and ``mandelbrot`` at 64x64).

Rate-controlled runs
--------------------

The ``target`` variant (``make test TESTS='^model_ffmpeg\.target'``) runs the lines of the case
file that start with ``target`` or ``qps``, all with deblocking disabled. A ``target`` line gives
the content, the size, the number of frames, the slice size, QPJ, QPMIN, QPMAX and three
targets, each in bits per macroblock or as ``qN``, the macroblock bits of the same frame coded
at fixed QP ``N``. Each line runs at every target with AQ strength 0 and 4, on a source that
repeats frame 0 of the content. A ``qps`` line gives the content, the size, the number of
frames, the slice size and a seed, from which the script draws a QP file with values of 0, 51
and random QPs.

=================== =============================================================================
Run                 Check
=================== =============================================================================
Both                ffmpeg decodes the stream to the reconstruction byte for byte and without
                    error under ``-err_detect explode``
Both                The slice QP in the bin trace equals the QP of the slice's first macroblock
``target``          Every macroblock QP and row QP equals a second implementation of the rules
                    in the script, computed from the traced activity and bits
``target``          Every frame of the run has the same macroblock bits
``qps``             Every macroblock QP equals the QP file
All runs together   At least one nonzero ``mb_qp_delta``, one wrapped into -26 to 25, and one
                    uncoded Intra 8x8 macroblock whose own QP differs from ``QP_pred``
=================== =============================================================================

The table that the script prints gives, for every run, the frame's macroblock bits against the
target, the frame's bytes and the range of macroblock QPs. The cases cover ramps, noise, edges,
mandelbrot, testsrc2 and smptebars, slices of one macroblock, of a few and of the whole frame,
a QP range of 20 to 30 with QPJ below it, and targets that rate control cannot reach.

Because nothing is carried from one frame to the next, every frame of a run of identical frames
is coded the same way. The accuracy of the buffer model on steady content is therefore the error
of one frame. The ``qN`` lines measure it at 320x368 (23 macroblock rows) from QPJ 26, with the
three targets taken from fixed QP 22, 32 and 42. The last run of
``make test TESTS='^model_ffmpeg\.target'`` gave, as macroblock bits against the target:

=========== ======================== ========================
Content     AQ 0, mean and worst     AQ 4, mean and worst
=========== ======================== ========================
hramp       6.8%, +14.0%             6.8%, +14.0%
vramp       2.0%, +3.5%              2.6%, +4.2%
uniform     0.0%, -0.1%              0.2%, -0.3%
gaussian    0.2%, +0.3%              0.2%, -0.3%
edges       7.1%, +9.1%              5.2%, +9.8%
mandelbrot  36.6%, +96.4%            28.6%, +72.1%
testsrc2    15.9%, +45.3%            12.6%, +33.5%
smptebars   120.9%, +160.7%          85.2%, +94.3%
All         23.7%, +160.7%           17.7%, +94.3%
=========== ======================== ========================

The mean is that of the absolute errors. Content of even texture lands within about 14% of the
target. Content whose detail is concentrated in part of the frame overshoots, because each row
projects the bits of the row two above it over the rest of the frame and moves at most 6 QP per
two rows. smptebars changes little in size between QP 22 and 42, so its targets are out of
reach from QPJ 26. These figures are printed for information and do not decide the result of
the test.

Capped runs
-----------

The ``cap`` variant (``JOBS=2 TESTS='^model_ffmpeg\.cap$' make test``) runs every plain line of
``dv/tests/cases/model_cap.txt`` with deblocking disabled. A line gives the content, the size,
the number of frames, the slice size (0 for one slice per frame), the QP and the cap, either in
bytes or relative to the push floor (``floor``, ``floor+N``, ``floor-N``), with optional rate
control and requirements. The script ``cap.py`` holds a second implementation of the Byte cap
rules and checks every run against it:

================================ ==============================================================
Check                            Rule
================================ ==============================================================
Floor                            ``--print-floor`` equals the floor recomputed in the script
Refusal                          A cap below the floor ends the model with exit status 3
Decoding                         ffmpeg decodes the stream to the reconstruction byte for byte
                                 and without error under ``-err_detect explode``
Counts                           ``A``, ``T`` and ``E`` of every macroblock in ``cap_f.txt``
                                 equal those recounted from the stream, the slice data and a
                                 second arithmetic coder run on the bin trace
Decision                         Every macroblock is reduced exactly when the rule gives it
                                 from the traced counts, and never before macroblock 16
Reduced form                     QP 51, Intra 16x16 mode 2, chroma DC, coded block pattern 0
                                 and no nonzero level
Frame size and status            Every frame is at most the cap, and ``status`` is 1 exactly
                                 when a macroblock was reduced
================================ ==============================================================

The cases cover caps at the floor and one byte below it for frames of 1, 17, 99 and 120
macroblocks, noise reduced from its second row, slices of one, five, seven and eleven
macroblocks, two frames in one run, rate control under a cap, a cap that is not reached and a
flat frame that never reaches its floor. A requirement fails the run when the trace does not
show it: ``reached`` and ``complete`` for the status, ``row:R`` for a first reduced macroblock
above row ``R``, and ``escapes:N`` for at least ``N`` emulation prevention bytes between the
counts of the last full macroblock and of the last macroblock.

A flat frame alone never reaches a cap at its floor, because every decision allows for 16
macroblocks of 3,200 bits and a flat macroblock takes a few bits. The ``corner`` content puts
one noise macroblock at address 0 (about 250 bytes at QP 22) into a flat field, which is enough
for the decision of macroblock 16 to reduce the rest of the frame. The reduced macroblocks code
the same bins over and over, so once their contexts have adapted the coder puts only zero bits
and the slice data turns into ``00 00 03`` groups, one emulation prevention byte for every two
data bytes. At 16x4320 and QP 22, 7 of the 28 bytes after the last full macroblock are
emulation prevention bytes, and at 640x480 11 of 71, with a run of nine groups at the end of the
slice.

The ``cap_limit`` variant runs the lines that start with ``limit``: noise at QP 12 and 18 in
slices of one macroblock and at QP 0 in one slice, whose macroblocks as decided exceed ``FB``
and are sent as I_PCM. The recount follows the ``P`` items of the bin trace and leaves out the
withdrawn bins.
