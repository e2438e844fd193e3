Syntax elements
===============

``alr_se`` holds the macroblock coefficient buffer and turns every completed macroblock into the
bins of its macroblock layer, its residual and its ``end_of_slice_flag``, each with its context
index, in coding order. Regular and terminate bins and the slice tokens leave on the regular
channel, up to four entries per transfer. Bypass bins (the exp-Golomb suffixes of
``coeff_abs_level_minus1`` and the coefficient signs) leave on the bypass channel, up to eight
per transfer. Binarization and context selection follow the rules of the encoding
specification (section Syntax) and of the standard (clauses 9.3.2 and 9.3.3.1). The unit runs
on its own gated clock, enabled by ``o_busy``. Its one parameter, ``MAX_WIDTH`` (1920 to 7680,
default 7680), sizes the top-row RAM and takes the value of the top level's parameter.

A macroblock whose coded size passes the limit of the encoding rules (section Macroblock size)
is sent again as I_PCM. ``alr_cabac`` measures the size and answers every macroblock with a
verdict. On an abort verdict ``alr_se`` drops the macroblock, returns its neighbour state to the
macroblock's start and sends it as I_PCM, taking the samples from the reconstruction part of the
coefficient buffer. The section Macroblock size limit below describes this.

A macroblock is split into steps: the slice start where there is one, the header, one step per
residual block, and the end. Every stage moves one step per cycle except the generator, which
takes as many cycles as the bins of the step need:

.. code-block:: text

   writers --> coefficient buffer (6 slots)
                  |
               sequencer --step--> reader a --> reader b --item--> prep one --> prep two --+
                                   group read,  block vector,      level        level list |
                                   line read    flags, header      attributes              |
                                                                                           |
               regular queue <--chunk-- generator <--------- item fifo (2) <---------------+
               bypass queue  <--run---- header, map, levels

The generator codes up to eight regular bins per cycle into a 32-entry queue, from which a
transfer register takes up to four per cycle, so that the regular channel stays full while the
generator passes from one element to the next.

Ports
-----

The ports are those of ``u_se`` in ``alr_top``.

========================= ===== ======================================================
Port                      Dir   Description
========================= ===== ======================================================
``i_clk``, ``i_rst_n``    in    Gated clock and synchronous reset
``i_flush``               in    Abort: every slot, step and queue is dropped
``o_idle``                out   No slot full or held, nothing in flight and no verdict owed
``o_busy``                out   Clock enable, see Abort and clock gating
``i_jobs``                in    ``slice_mbs`` and ``frame_mbs`` of each job are used
``o_luma_slot_free``      out   Per slot, the luma part may be written
``o_chroma_slot_free``    out   Per slot, the chroma part may be written
``i_luma_wr_*``           in    One 128-bit luma word (slot, word 0 to 31)
``i_luma_info_*``         in    ``mb_luma_info_t`` of a slot, marks the luma part full
``i_chroma_wr_*``         in    One 128-bit chroma word (slot, word 0 to 15)
``i_chroma_info_*``       in    ``mb_chroma_info_t`` of a slot, marks the chroma part full
``i_recon_luma_wr_*``     in    One luma reconstruction row of a slot (row 0 to 15, byte mask)
``i_recon_chroma_wr_*``   in    One chroma reconstruction row of a slot (row 0 to 7, byte mask)
``i_verdict_valid``       in    Verdict of the next macroblock without one, a one-cycle pulse
``i_verdict_pcm``         in    0 commits the macroblock, 1 aborts it
``i_run_long``            in    The coder holds a long outstanding run, see Macroblock size limit
``o_reg_valid``           out   Regular transfer offered
``i_reg_ready``           in    Regular transfer taken
``o_reg_count``           out   Entries in the transfer, 1 to 4
``o_reg_entries``         out   ``reg_entry_t`` lanes, lane 0 first in coding order
``o_byp_valid``           out   Bypass transfer offered
``i_byp_ready``           in    Bypass transfer taken
``o_byp_count``           out   Bins in the transfer, 1 to 8
``o_byp_bins``            out   Bypass bins, bit 0 first in coding order
========================= ===== ======================================================

A transfer stays unchanged while it is not taken, except that an abort verdict drops it. Lanes
beyond the count are zero. The ``slice`` field of a regular entry is filled only for
``REG_SLICE_START`` and ``REG_SLICE_END`` and is zero otherwise. The ``ctx`` of a terminate
entry is 276. ``pcm`` is the sample of a ``REG_PCM`` entry and zero otherwise.

Coefficient buffer
------------------

The buffer has six slots of one macroblock each. Each slot part is its own flop array (luma 32
words, chroma 16 words of 128 bits), so no array exceeds 4,096 bits, and the writers and the
reader never share a part. The word layout and the free and full protocol are those of the
pipeline specification: an info write sets the part full, and the part stays not free until
the reader has read its last block. The sequencer reads the slots in rotation, counting from 0
after reset and flush like the writers.

The reader sees a slot as seven groups of 64 levels, one of which is read per cycle:

=============== ============================================================
Group           Levels
=============== ============================================================
Luma 0 to 3     Luma words ``8g`` to ``8g + 7`` (one 8x8 block, or four 4x4
                blocks of an Intra 16x16 macroblock)
Cb, Cr          Chroma words 0 to 7 or 8 to 15 (one plane)
Luma DC         Level 0 of luma words 0, 2, ... 30, the 16 Intra 16x16 DC
                levels in scan order
=============== ============================================================

Each slot also holds the reconstruction of its macroblock, 16 luma rows and 8 chroma rows of
128 bits. A chroma row holds the Cb samples in bytes 0 to 7 and the Cr samples in bytes 8 to 15,
and byte 0 is the leftmost sample. A row write sets only the bytes of its mask. The luma writer
writes the luma rows of a slot while ``o_luma_slot_free`` is high and before the luma info
write, and the chroma writer likewise.

The coefficient part of a slot is read through when the END step of its macroblock leaves reader
stage a. The slot is then held (``held_r``) until its macroblock can no longer be aborted, and
only then offered to the writers again. An abort verdict marks every held slot full again,
because the aborted macroblock and those read behind it are read once more.

Sequencer
---------

The sequencer waits until both parts of the slot in rotation are full, copies the two info
records, and then issues one step per cycle:

================ ==========================================================================
Step             Issued
================ ==========================================================================
START            For the first macroblock of a slice, with the slice info below
HEADER           Always
Luma DC          Intra 16x16
Luma AC 0 to 15  Intra 16x16 with a luma pattern of 15, in ``luma4x4BlkIdx`` order
Luma 8x8         Intra 8x8, for each block whose pattern bit is set
Chroma DC        Cb then Cr, when the chroma pattern is not 0
Chroma AC        Cb blocks 0 to 3 then Cr blocks 0 to 3, when the chroma pattern is 2
END              Always
================ ==========================================================================

The slice info of a START is ``job`` and ``first_mb = mb_addr`` of the first macroblock,
``slice_qp`` = its QP, ``first_in_frame = (mb_addr == 0)`` and ``last_in_frame =
(mb_addr + slice_mbs >= frame_mbs)``. The END of a macroblock with ``last_in_slice`` carries the
same info for the slice end token.

Reader
------

Stage a reads the step's group into a 1,024-bit register and, for a HEADER, reads the top-row
word of the macroblock's column. Stage b builds the block vector of a block step (up to 64
levels in scan order, the significance mask and the ``coded_block_flag``), and computes every
context increment that depends on neighbours:

* ``mb_type``, ``transform_size_8x8_flag``, ``intra_chroma_pred_mode`` and
  ``coded_block_pattern`` from the left and top edge records and the macroblock's own pattern,
* ``coded_block_flag`` of each 4x4, DC and chroma block from the flags of earlier blocks of the
  macroblock and the edge records, an unavailable neighbour counting as 1,
* ``mb_qp_delta`` from the previous macroblock of the slice in decoding order.

Stage b also plans the header for the generator: it assigns each header element in order to a
chunk of eight lanes and a first lane, opening a new chunk when an element does not fit.

An Intra 8x8 neighbour has no ``coded_block_flag`` of its own, so its 4x4 flags are recorded
as its pattern bits.

The edge records are 26 bits:

================= ====== ======================================================================
Field             Bits   Meaning
================= ====== ======================================================================
``pcm``           1      I_PCM
``modes``         8      Intra 8x8 modes of the two 8x8 blocks on the edge, 2 (DC) for Intra
                         16x16 and I_PCM
``i16``           1      Intra 16x16 or I_PCM (0 also means ``transform_size_8x8_flag`` is 1)
``chroma_nz``     1      ``intra_chroma_pred_mode`` is not 0
``cbp_luma``      2      Pattern bits of the two 8x8 blocks on the edge
``cbp_chroma_nz`` 1      Chroma pattern is not 0
``cbp_chroma_ac`` 1      Chroma pattern is 2
``dc``            1      Intra 16x16 DC flag, 0 for Intra 8x8
``luma``          4      4x4 flags along the edge (AC flags, or pattern bits for Intra 8x8)
``chroma_dc``     2      Cb and Cr DC flags
``chroma_ac``     4      AC flags of the two edge blocks of each plane
================= ====== ======================================================================

The left record of the previous macroblock is kept in flops and is read only when ``avail_a``
is set. The bottom records of a macroblock row are kept in a single-port RAM
(``alr_ram_sp``, ``MAX_WIDTH / 16`` words of 26 bits), written by END and read by
HEADER and used only when ``avail_b`` is set. An I_PCM macroblock leaves a record in which every
flag is 1 except ``chroma_nz``, so the context increments of its neighbours follow the
standard's rules for an I_PCM neighbour without a case of their own.

Stage b derives ``prev_intra8x8_pred_mode_flag`` and ``rem_intra8x8_pred_mode`` of an Intra 8x8
macroblock from the decided modes (``mb_luma_info_t.modes``) as clause 8.3.2.1 of the standard
prescribes. The prediction of a block is the smaller of the modes of its left and upper 8x8
neighbours, or 2 when either lies in a macroblock outside the slice or the picture. A
neighbour in an Intra 16x16 or I_PCM macroblock counts as mode 2. A HEADER that follows an END
in stage b waits one cycle, so that a frame one macroblock wide reads the word the END has just
written.

QP coding
---------

The QP of a macroblock is the ``qp`` of its luma info record, the QP that ``alr_rec`` quantized
it with. It changes from one macroblock to the next when rate control is on. The slice QP is
the QP of the first macroblock of the slice. The sequencer copies it into ``slice_qp`` of the
slice info, which ``alr_cabac`` uses to initialize its contexts and ``alr_nal`` writes into the
slice header as ``slice_qp_delta``.

Stage b keeps ``QP_pred`` in ``qp_pred_r``. On the first macroblock of a slice ``QP_pred`` is the
slice QP, so that macroblock's delta is 0. A macroblock sends ``mb_qp_delta`` when it is Intra
16x16 (whatever its pattern) or when its coded block pattern is not 0. The delta is
``QP - QP_pred`` brought into -26 to 25 by adding or subtracting 52, which is the value a decoder
adds back modulo 52, and ``QP_pred`` then becomes the macroblock's QP. An Intra 8x8 macroblock
with a zero pattern sends none, and ``QP_pred`` keeps its value for the next macroblock whatever
QP the macroblock was quantized with. Its levels are all zero, so its reconstruction does not
depend on that QP. An I_PCM macroblock sends none either and leaves ``QP_pred`` unchanged.

The delta is mapped to ``2d - 1`` for ``d > 0`` and ``-2d`` otherwise and sent in unary. The
first bin uses context 60 plus ``ctxIdxInc``, the second context 62 and the rest context 63.
``ctxIdxInc`` is 1 when the previous macroblock in decoding order lies in the same slice and
sent a nonzero ``mb_qp_delta``, and 0 otherwise (``prev_dqp_nz_r``). A macroblock that sent
none, I_PCM included, counts as a zero delta. The generator's header chunk holds the first seven bins, and the
rest follow eight per cycle.

===================== ========================================================================
Register              Meaning
===================== ========================================================================
``qp_pred_r``         ``QP_pred`` after the last macroblock header
``prev_dqp_nz_r``     The last macroblock sent a nonzero ``mb_qp_delta``
===================== ========================================================================

Preparation
-----------

The level engine works on the nonzero levels of a block in reverse scan order. Preparation
stage one derives, for every scan position, the number of prefix bins (``min(abs, 14)``),
whether the level is big (``abs >= 15``), and for a big level ``abs - 14`` and the length of its
exp-Golomb prefix. It also finds the last significant position and forms running counts inside
each group of eight positions by three doubling steps. Stage two adds the group bases, formed
the same way over the eight groups, which gives for every level the listed levels ahead of it,
the levels above 1 ahead of it, and ``bin_end``, the end of its prefix bins counted from the
first level of the block. The first two give its two ``coeff_abs_level_minus1`` context
increments, because ``numDecodAbsLevelEq1`` only matters while no level above 1 has been coded,
when it equals the levels listed so far. The nonzero levels are then compacted to the front of a
64-entry list through six shift layers, one per bit of the distance. The levels move by
nondecreasing distances that grow by less than their separation, so no two ever meet in a layer.
Every list entry carries a valid bit.

Generator
---------

The generator takes the next item from the item FIFO in the cycle in which it finishes the
current one. It copies the item fields and the level list into registers of its own, and turns
the significance mask into 64 map entries, each holding the position's flag, whether the
position lies ahead of the last significant one or is that one, and its two context increments.
No loop therefore starts at the FIFO output, and no item costs an idle cycle. Each cycle forms one
chunk of up to eight regular entries and, for the level engine, one run of up to 40 bypass bins.
It waits while the regular queue has less than eight free entries behind the chunk in flight,
while the bypass queue cannot take a full run behind the runs in flight, or while a slice token
finds the slice info FIFO full.

============= ======================================================================================
Item          Cycles
============= ======================================================================================
START         One, ``REG_SLICE_START``
HEADER        One per chunk planned by the reader, which packs whole elements while they fit in
              eight lanes: ``mb_type`` (1 to 7 bins, the second Intra 16x16 bin being a terminate
              bin), ``transform_size_8x8_flag``, the four ``prev_intra8x8_pred_mode_flag`` and
              ``rem_intra8x8_pred_mode`` groups, ``intra_chroma_pred_mode``, the pattern prefix and
              suffix, and the first seven bins of ``mb_qp_delta``. Further ``mb_qp_delta`` bins
              follow eight per cycle.
Block         A block without levels sends its ``coded_block_flag`` alone. Otherwise the
              significance map runs first, with the flag in lane 0 of its first cycle, then the
              levels.
END           One, ``end_of_slice_flag`` as ``REG_TERMINATE`` with ``mb_end``, followed in the same
              chunk by ``REG_SLICE_END`` on the last macroblock of a slice
PCM           48, eight ``REG_PCM`` samples each, read from the reconstruction part of the slot
============= ======================================================================================

The significance map engine looks at the next eight map entries. A position ahead of the last
significant one takes one bin, or two when it is significant (``last`` 0). The last significant
position takes two bins, or none when it is the last position of the block. The engine takes
whole positions while they fit in eight lanes and splits a two-bin position when only its first
bin fits, remembering that its ``last`` flag is still due. The map shifts by the positions
taken, selected straight from their thermometer, so the loop holds no position arithmetic.

The level engine looks at the next eight list entries. Its state is the first bin of the cycle
and that plus eight. A level whose ``bin_end`` lies within the window completes, and a completed
big level ends the cycle, so its suffix is always the end of the cycle's bypass run. The list
shifts by the completed levels, and the block ends when the last valid entry completes. The loop
therefore holds only comparisons with the window end and the shift. The bypass run (signs of the
completed levels, then the unary prefix, zero, low bits and sign of a big level) is formed in the
bypass queue one cycle later. The last prefix bin of every level carries in ``bypass_count`` the
bypass bins that follow it (1, or ``2q + 2`` for a big level whose suffix has a ``q``-bin
prefix).

Queues and channels
-------------------

The regular queue holds 32 entries and the slice infos of up to four tokens in a
side FIFO. Its transfer register loads up to four entries whenever it is empty or taken, and
pulls one slice info for each token among them. The bypass queue first forms a chunk's run,
then writes it into a 128-bit ring, and its transfer register loads up to eight bins.
Nothing on the bypass path waits for the regular channel, so the coder can always obtain the
bypass bins that an entry names.

Macroblock size limit
---------------------

The generator counts for every macroblock ``W = 2 R + B`` over the chunks it forms, where ``R``
is the regular and terminate bins and ``B`` the bypass bins. Slice tokens and I_PCM samples
do not count. The count saturates at 4,095. A macroblock is awaited when ``W`` is above
``MB_LIMIT_SAFE`` (1,600) or ``i_run_long`` is high in the cycle in which its END chunk is
formed. ``alr_cabac`` raises ``i_run_long`` early enough that the outstanding run in front of a
macroblock formed while it is low stays within ``MB_RUN_SAFE``. By the safe bounds of the
encoding rules, a macroblock that is not awaited is never aborted. It is resolved when its END
chunk is formed, and its slot is released.

An awaited macroblock waits for its verdict. Its ``end_of_slice_flag`` entry carries ``waited``,
which the coder's assertions use to check that no other macroblock is aborted. Its END chunk carries a mark, on which
the regular queue sets a barrier after the macroblock's last entry, counted in entries. The
transfer register never loads an entry behind the barrier, so no regular entry of the next
macroblock leaves before the commit verdict removes the barrier. The bypass queue has no
barrier. The coder takes a bypass bin only after the regular bin in front of it, so the bypass
bins of the next macroblock wait in its input FIFO, and an abort drops them there and in the
bypass queue alike. The stages above go on with the next macroblock until the queues are full,
so the wait costs only the cycles in which the queues would have drained.

Reader stage b passes the END step of a macroblock only when the macroblock before it is
resolved. The header and blocks of the next macroblock pass meanwhile. At most one macroblock
past the reader can therefore be aborted, and only its own neighbour state must be returned.

Verdicts arrive one per macroblock in coding order. ``alr_se_verdict`` keeps the slot of the
next macroblock without a verdict (``verdict_slot_r``), which a commit advances in slot
rotation, and matches the verdict that a barrier waits for by a 6-bit sequence number, because
``alr_cabac`` may owe verdicts for more macroblocks than there are slots.

An abort verdict acts in its own cycle:

* the stages below the sequencer, the item FIFO and both queues drop everything, a transfer
  taken in that cycle included,
* stage b returns ``qp_pred_r``, ``prev_dqp_nz_r`` and ``left_r`` to the values they had at the
  aborted macroblock's header, kept per slot in ``snapshot_r``, and in the next cycle writes
  back the top-row word that the header had read,
* every held slot is marked full again,
* the sequencer returns to the aborted slot and issues it in I_PCM form.

The I_PCM form has no slice start, because the slice start token of the slice was taken before
any bin of the macroblock. Its steps are HEADER, PCM and END, which send:

================ ===========================================================================
Entries          Content
================ ===========================================================================
1                ``mb_type`` bin 0 = 1, context 3 plus the usual increment
1                ``REG_TERMINATE`` bin 1, ``mb_end`` 0
384              ``REG_PCM``, 256 luma samples in raster order, then 64 Cb and 64 Cr, ``bin``
                 1 on the last one only
1 or 2           ``end_of_slice_flag`` with ``mb_end``, and ``REG_SLICE_END`` on the last
                 macroblock of a slice
================ ===========================================================================

An I_PCM macroblock always receives a commit verdict. It is resolved when its END chunk is
formed, unless ``i_run_long`` makes it awaited.

===================== ========================================================================
Register              Meaning
===================== ========================================================================
``held_r``            Per slot, read through but not yet resolved
``pending_r``         A macroblock has passed the reader's END and is not yet resolved
``wait_r``            That macroblock is awaited
``verdict_slot_r``    Slot of the next macroblock without a verdict
``sent_r``            Macroblocks whose ``mb_end`` entry was taken, less commit verdicts
``barrier_r``         Regular queue, the position after the waiting macroblock's last entry
===================== ========================================================================

Abort and clock gating
----------------------

A flush or reset clears the full and held flags, the slot rotation, the verdict pointers and
counts, every valid bit, phase and pointer, and the QP prediction. Datapath registers and the top-row RAM are not cleared, because
nothing reads them before they are written again. ``o_idle`` is high in the cycle after a flush.

``o_busy`` is high only in cycles in which a register of the unit is updated or a transfer is
taken. A stage that holds an item while the stage below has no room, or that waits for an input,
adds nothing to it. A transfer held for ``alr_cabac`` keeps its valid, count and bins with the
clock stopped, and the ``i_reg_ready`` or ``i_byp_ready`` that takes it enables the clock in the
same cycle. The enable is the OR of these terms:

=================== ===========================================================================
Part                Term
=================== ===========================================================================
Coefficient buffer  A word, reconstruction row or info write input is valid
Verdict             ``i_verdict_valid``
Sequencer           A full slot is captured, the reader takes a step, or ``restart_r`` is set
Reader              A step is taken, stage a or b advances, or ``top_fresh_r`` or ``restore_r``
                    is set
Preparation         An item is taken, or stage one or two advances
Generator           An item is loaded, a chunk is formed (``fire``), or ``chunk_valid_r`` or
                    ``byp_valid_r`` is set
Regular queue       A chunk arrives, a transfer is taken, or the empty transfer register loads
                    from the queue in front of the barrier
Bypass queue        A chunk arrives, ``run_valid_r`` is set, a transfer is taken, or the empty
                    transfer register loads from the ring
=================== ===========================================================================

The item FIFO has no term, because it moves only on a push from preparation or a pop by the
generator, and both are terms of those stages. ``top_fresh_r``, ``chunk_valid_r``,
``byp_valid_r`` and ``run_valid_r`` load in every cycle and fall back to 0 on their own. Each of
them therefore keeps the clock for the cycle in which it clears. Every other register loads only
on one of the terms above, datapath registers together with their valid bit. A stage held by a
barrier or by the END hold adds no term, so while only a verdict is awaited the clock stops,
and the verdict itself enables it.

Assertions
----------

=============================== =================================================================
Module                          Checks
=============================== =================================================================
``alr_se_coef_buf``             No word or info write into a full part, no reconstruction row
                                written into a slot that is not free, slots below 6, releases
                                only of full slots that are not held, resolves only of held
                                slots, write controls known
``alr_se_seq``                  Steps stable while stalled, Intra 16x16 pattern 0 or 15, chroma
                                pattern not 3, no step in the cycle after a restart
``alr_se_read``                 Items stable while stalled, every coded 8x8 block and every
                                pattern consistent with the levels, a sent ``mb_qp_delta``
                                within -26 to 25 and its QP at most 51, top-row column in range,
                                no END passed while held
``alr_se_prep``                 Items stable while stalled, a coded block lists a level
``alr_se_gen``                  Chunk sizes, a bin in every cycle that does not finish an item,
                                the level engine within its list, samples only after an I_PCM
                                header (its three lane modules are combinational and are checked
                                through it)
``alr_se_reg_queue``            Transfers stable and of 1 to 4 entries, no overflow, a slice
                                info for every token, nothing taken beyond the barrier
``alr_se_byp_queue``            Transfers stable and of 1 to 8 bins, no overflow, runs within
                                40
``alr_se_verdict``              A commit only for a macroblock sent, the verdict count never
                                wraps, an abort only for a macroblock that is not resolved, one
                                pending macroblock at a time, every coded END expected, the
                                waited verdict never passed
``alr_se``                      Nothing offered while idle, idle after a flush, ``MAX_WIDTH``
                                within 1920 to 7680
=============================== =================================================================

Verification
------------

The testbench (``dv/unit/se``) runs the reference model on each case, drives the buffer as the
loop and the chroma unit would (every coefficient word and reconstruction row of a part in a
random order with random gaps, each row in two writes of complementary random byte masks,
then the info record, each writer counting its own slots), and compares every transfer on both
channels with the expected stream: kind, bin, context index, ``bypass_count``, ``mb_end``,
the I_PCM sample and the slice info of tokens.

The expected stream comes from a syntax reference of the testbench's own (``syntax.py``),
written from clause 9.3 of the standard. ``prepare`` first requires it to reproduce the model's
bin trace exactly on every frame with no macroblock in I_PCM, and its 8x8 mode prediction to
reproduce the model's flags and remainders. Frames in which the model converts a macroblock are
named in its log and not compared. It then chooses, in seven cases, macroblocks above
the safe bound to be aborted (some at random, and the first and last of every slice) and
writes for each the bins of its first coding followed by its I_PCM coding, with the changed
contexts of the macroblocks after it. The reconstruction samples are random bytes.

The testbench answers every macroblock with a verdict in coding order. An abort comes at a
random cycle after the first entry of the first coding has been taken and every earlier bypass
bin as well, so it falls in the middle of a macroblock, at its end, or during the wait, under
the random back-pressure of both channels. A transfer taken in the cycle of the abort is
discarded with the rest of the first coding. A commit comes one to four cycles after the final
``mb_end`` entry, and in the cases with back-pressure, for a quarter of the awaited
macroblocks, 48 cycles after it. ``i_run_long`` is raised for stretches of about 300 cycles at
random, about every 2,000 cycles. The ``waited`` flag must be set on the final ``mb_end``
entry of every macroblock above the safe bound and on no other entry, the run must hold
macroblocks within the bound that are awaited because of ``i_run_long``, and every entry is
checked to leave only after the verdict of each earlier awaited macroblock. Bypass bins may leave
before it, and their number is printed. It is usually 0, because the significance map of the
next macroblock's first block fills the regular queue before its first bypass bin is formed. While a verdict is held and no write arrives and no transfer
is taken for 16 cycles, the gated clock must stand still. The unit runs on a clock gate driven by ``o_busy``, and the testbench
checks that the gated clock stops after each case. A second instance on the free-running clock
receives the same inputs, and its outputs (``o_busy``, ``o_idle``, the slot free flags and both
channels) must equal those of the gated instance in every cycle outside reset and flush. A
register update that the enable misses is reported in the cycle in which it reaches a port. Both channels see random back-pressure.
Flushes and resets are placed at a random point of some cases, after which the frame is
written and checked again from its start, and the run starts from random register contents.

The cases cover every content of the content generator and three frames of the testbench's
own (smooth regions under weak noise with flat, offset or textured chroma), QP 0 to 51, slices
of 1, 2, 3 and 5 macroblocks and whole frames, chroma offsets -12 to 12, frames 16, 32, 48, 64
and 128 pixels wide, runs of up to six frames that follow each other without the unit draining,
levels up to 2,279 (an 11-bin suffix prefix), and all 25 ``mb_type`` values. ``prepare`` fails
when a ``mb_type`` value is not covered.

The I_PCM cases hold 37 aborted macroblocks, 19 of them first and 19 last in their slice, 9 in
one-macroblock slices (the first macroblock of a frame among them), 16 macroblocks with an
I_PCM left neighbour and 4 with an I_PCM upper neighbour, and three cases with a flush or reset
in the middle. ``prepare`` fails unless each of these counts is nonzero.

Nine cases change the QP from one macroblock to the next. Six give the model a QP file (random
QPs from 0 to 51, QPs from 38 to 51 where most macroblocks code no residual, a walk of small
steps, and a cycle of 0, 51, 26, 0, 25, 51, 1 and 50 whose deltas wrap), and three use the
model's rate control with AQ strengths 0, 4 and 7. ``prepare`` follows ``QP_pred`` through the
model's macroblock trace and fails unless the cases hold nonzero deltas, deltas that wrap, and
macroblocks without a delta whose QP differs from ``QP_pred``.

Measured results
----------------

Rates count the cycles from the first transfer offered to the last one taken, less the cycles
in which a regular transfer was offered and not taken. "Ready low" is the share of cycles in
which the testbench holds ``i_reg_ready`` low, and the cycles per macroblock include those
cycles. "Enabled" is the share of cycles from the start of a case to its last transfer in which
the gated clock runs. "Aborts" counts the macroblocks sent again as I_PCM. Their first coding is
counted in the rates, and their samples are not bins, so a case with aborts shows a lower bin
rate. Every case includes the waits for the commit verdicts of the macroblocks above the safe
bound. The writers take 32 cycles or more per macroblock, so small macroblocks are bound by
them. All figures are printed by ``make test`` (``se.default``).

=============================== ======= ============ ============ ============= ========= ======
Case (content, size, QP)        Ready   Regular per  Bypass per   Cycles per    Enabled   Aborts
                                low     cycle        cycle        macroblock
=============================== ======= ============ ============ ============= ========= ======
uniform noise 64x48, QP 22      none    3.980        0.654        856           99.7%     0
uniform noise 32x32, QP 12      30%     3.205        1.418        589           94.8%     3
smptebars 32x32, QP 0           30%     1.882        0.955        213           93.8%     3
testsrc2 64x48, QP 27           30%     3.651        0.653        265           91.1%     0
edges 64x32, QP 37              50%     3.931        0.575        259           89.5%     0
diagonal 48x48, QP 37           30%     3.482        0.611        41            97.9%     0
flat 32x32, QP 12               20%     0.792        0.450        31            89.6%     0
=============================== ======= ============ ============ ============= ========= ======

A frame with only a few bins per macroblock runs at the writers' rate. Over all cases the clock
runs in 94.5% of the cycles. A regular transfer that waits for ``alr_cabac`` stops the clock
only in a cycle in which the generator also has no room, the bypass channel moves nothing and
no write arrives. In 1,359 cycles a verdict was held with nothing else moving, and the clock
stood still in each of them.

Timing
------

``make synth SYN_UNIT=se`` maps the whole unit onto ASAP7 and times it at the slow corner before
placement. The worst setup slack is +147.4 ps, on the clock enable ``o_busy``, from the
generator's level list ``list_r``. The worst register-to-register path has +220.7 ps, from the
reader's item register through the first preparation stage into ``one_attr_r``. No endpoint
fails. The netlist has 518,037 cells and 69,247 um2. Before the bypass barrier was removed and
the long-run flag added, the worst slack was +191.5 ps, on ``o_busy`` from the bypass queue's
``run_count_r`` through the room check of the generator. The item FIFO is two FIFOs of half the width that move
together, because the flow refuses an inferred array above 4,096 bits.
