Entropy coder and bitstream writer
==================================

``alr_cabac`` turns the bins of ``alr_se`` into the bytes of each slice's data, and
``alr_nal`` wraps those bytes in parameter sets, slice headers and NAL units and writes them
into the host's ring over the AXI4 write manager. Both units run on their own gated clocks,
enabled by their ``o_busy``, and both follow the port lists of ``alr_top``. The field values of
the parameter sets and headers, the bit count per macroblock and the ``cabac_zero_word`` rule
are given in Encoding rules and are not repeated here.

Arithmetic coder
----------------

The coder of clause 9.3.4 of the H.264 standard is built as three stages, following the
4320p60 H.264/AVC intra-frame encoder chip paper, Section III. Stages 1 and 2 form the four-bin
range coder ``alr_cabac_hpc``, which sees regular and terminate bins only. Stage 3 merges the
bypass bins back into bin order, updates low for a whole group of bins in one cycle, resolves
carries through the outstanding bits and packs the bits into bytes for ``alr_nal``.

========================= ====================================================================
Module                    Contents
========================= ====================================================================
``alr_cabac``             Input FIFOs, the FIFOs between the stages, credit check, item
                          register, idle and busy
``alr_cabac_front``       Hands runs of regular and terminate bins to stage 1 and passes slice
                          tokens in order
``alr_cabac_hpc``         Stages 1 and 2, idle and busy of the range coder
``alr_cabac_hpc_window``  Stage 1: bin window, chained transitions, group choice, forwarding,
                          pre-normalized candidates
``alr_cabac_hpc_ctx``     Context memory in flops and its initialization
``alr_cabac_hpc_range``   Stage 2: group register, the four paths, range register, results
``alr_cabac_merge``       Bypass buffer, segments of regular bins with their bypass runs
``alr_cabac_low``         Addends, positions, carry-save sum, low register, bits leaving low
``alr_cabac_emit``        Outstanding bits, descriptors, bits per macroblock, bins per slice,
                          pending bits at each macroblock end
``alr_cabac_pack``        Bit packer, one or two bytes per cycle, macroblock marks
``alr_cabac_hold``        Output hold of the macroblock without a verdict, output FIFO
``alr_cabac_hpc_pkg``     Types, Tables 9-44 and 9-45 of the standard, pre-normalized tables
``alr_cabac_pkg``         Types and sizes of stage 3
``alr_cabac_init_rom``    I-slice (m, n) table, generated
========================= ====================================================================

``alr_cabac_init_rom`` is written by ``dv/scripts/gen_cabac_tables.py`` from the I-slice
columns of tables 9-12 to 9-33 of the standard. It has 15 rows of 32 contexts. Contexts 11 to
59 and 276, which an I slice never reads, and the padding of the last row (ctxIdx 460 to 479)
hold (0, 0). The file list of the range coder alone is ``rtl/cabac/hpc.f``.

Input channels
~~~~~~~~~~~~~~

Each channel buffers whole transfers, so ``alr_se`` can burst while the coder works. The
regular channel holds 8 groups of up to 4 entries, one in the head register of
``alr_cabac_front`` and 7 in the regular FIFO behind it, and the bypass FIFO holds 8 groups of
up to 8 bins. The head register holds the group in use, shifted so that its next entry is in
lane 0. While it is empty, the front works on the group that ``alr_se`` offers in that cycle and
keeps what it leaves of it. Once the head group is used up, the head register loads the FIFO
head or, with the FIFO empty, the offered group. A group is written to the FIFO only while the
head register holds another. The front takes the entries from lane 0 up to the next slice token, at most 4, and
offers them to stage 1 in the same cycle, which reads their contexts at once. Both sources of
the lanes are registers, so only one select lies in front of the context read. A run also ends
after the bin that closes a macroblock (``mb_end``). A slice
start, slice end or ``REG_PCM`` entry is passed on as a token only once the bins before it have
left stage 2, so it enters the FIFO towards stage 3 in bin order. A slice start also starts the
context initialization.

Stage 1
~~~~~~~

Bins wait in a window of 12 entries. Every entry holds its bin and the state of its context
after all bins already taken, so entries of one context hold the same state. The four entries
at the head form the group. A head bin sees the state of its own entry, or, when an earlier
head bin has the same context, the state after the latest such bin. The chain of transitions
is at most three long. Whether two head bins share a context is registered with the entries,
so the chain starts from flops.

A group takes four bins when at least one of the four is an LPS, and three when all four are
MPS. A terminate bin of value 1 counts as an LPS. With fewer than four bins in the window the
group takes all of them. The updated states of the bins taken are written to the context
memory and forwarded into the entries that stay and into input lanes arriving in the same
cycle. The next window is built for three and for four bins taken, and the choice between the
two is the last gate before the flops.

A group never reaches past a bin with ``mb_end``, so every group belongs to one macroblock and
the last group of a macroblock may be short. The bins of the next macroblock enter the window
behind it without waiting. As the first group of a macroblock is taken, the whole context
memory is copied into a snapshot register before the group's updates are written, which is the
context state at the macroblock start. Stage 2 likewise saves its range register in the cycle
in which that group is coded. The snapshots are taken at every macroblock start and are read
only by an abort, which can only follow a macroblock whose verdict ``alr_se`` awaits, so no
later macroblock has started when it comes.

For each bin of the group stage 1 looks up the four rLPS values of its state, one per quarter
of the range, together with each value shifted left until bit 8 is set and the size of that
shift. The shifted values and shifts come from a constant table computed from Table 9-44 when
the design is elaborated.

Stage 2
~~~~~~~

The range update has four paths. Each path chains three full units and one LPS-only unit.

====== ========= ========= ========= =========
Path   Bin 0     Bin 1     Bin 2     Bin 3
====== ========= ========= ========= =========
0      LPS-only  full      full      full
1      full      LPS-only  full      full
2      full      full      LPS-only  full
3      full      full      full      LPS-only
====== ========= ========= ========= =========

Stage 1 selects, one-hot, the path whose LPS-only unit sits on the first LPS among bins 0 to
2, and path 3 when those three are MPS. Path 3 then codes bin 3 when it is an LPS, and
otherwise codes the first three bins. A full unit selects rLPS by the quarter of the incoming
range, subtracts it, and renormalizes an MPS by at most one shift, which the borrow of that
subtraction decides. It has no other carry chain. For an LPS it takes the pre-normalized value
and its shift. An LPS-only unit is the quarter select alone. A normalized range always has bit
8 set, so the range register and the units keep bits 7:0 only. The range is set to 510 at
slice start.

Context memory
~~~~~~~~~~~~~~

The 460 contexts (ctxIdx 0 to 459) are 7-bit flops, valMPS and pStateIdx, which stage 1 reads
and writes directly. They are initialized at slice start from the I-slice (m, n) values and
SliceQP, which is clipped to 51. One table row of 32 contexts is written per cycle, straight
from the table through the arithmetic, so a slice start keeps stage 1 busy for 15 cycles. The
contexts are not reset. ``CONTEXTS`` sets the size of the memory, 460 in the design and 8 in
the proofs.

Terminate bins
~~~~~~~~~~~~~~

A terminate bin uses no context. Its rLPS is 2 in every quarter. A value of 0 codes like an MPS
(range minus 2, then at most one shift). A value of 1 codes like an LPS whose pre-normalized
range is 256 with a shift of 7. Stage 3 adds the flush to it. It ends the slice, or, with
``mb_end`` clear, it is the I_PCM ``mb_type`` terminate bin and I_PCM samples follow.

Range coder interface
~~~~~~~~~~~~~~~~~~~~~

================== === ======================= ==============================================
Port               Dir Width                   Meaning
================== === ======================= ==============================================
``i_clk``          in  1                       Clock, gated by ``o_busy``
``i_rst_n``        in  1                       Synchronous reset, active low
``i_flush``        in  1                       Drops every bin in the core and any
                                               initialization, in one cycle
``o_idle``         out 1                       No bin in the core and no initialization
``o_busy``         out 1                       ``i_valid``, ``i_init_valid`` or not idle
``i_init_valid``   in  1                       Slice start
``o_init_ready``   out 1                       Equal to ``o_idle``
``i_init_qp``      in  ``QP_W``                SliceQP
``i_restore``      in  1                       Drops every bin in the core and returns the
                                               contexts and the range to their values at the
                                               start of the newest macroblock
``i_reinit``       in  1                       Sets the range to 510 after I_PCM samples,
                                               contexts kept
``i_valid``        in  1                       Bins offered
``o_ready``        out 1                       All offered bins are taken
``i_count``        in  ``REG_LANE_CNT_W``      Bins offered, 1 to 4, in lanes 0 upward
``i_bins``         in  4 x ``hpc_bin_t``       Kind, bin value, ctxIdx and tag of each lane
``o_valid``        out 1                       Results present
``i_ready``        in  1                       Results taken
``o_count``        out ``REG_LANE_CNT_W``      Results present, 1 to 4, in lanes 0 upward
``o_results``      out 4 x ``hpc_result_t``    One result per coded bin, in bin order
================== === ======================= ==============================================

================ ====================================================================
Input field      Value
================ ====================================================================
``coding.kind``  Regular or terminate
``coding.ctx``   ctxIdx, 0 to 459, ignored for a terminate bin
``bin``          Bin value
``tag``          ``bypass_count`` and ``mb_end``, carried to the result untouched
================ ====================================================================

The input transfers all ``i_count`` lanes when ``i_valid`` and ``o_ready`` are both high.
Offered bins must stay unchanged until they are taken. ``o_ready`` depends on registers only.
It is low during initialization and while the window holds more than 8 bins. A slice start is
taken only when the core is idle. After a terminate bin of value 1, which must be the last
lane of its transfer, the next bins follow a slice start. Results follow the usual valid and
ready rule and stay unchanged while stalled. Every result group holds the bins of one stage 1
group, so ``o_count`` is the number of bins taken in that cycle.

============== ====================================================================
Result field   Value
============== ====================================================================
``kind``       Regular or terminate, as offered
``bin``        Bin value, as offered
``tag``        ``bypass_count`` and ``mb_end``, as offered
``lps``        1 when the bin is an LPS, or a terminate bin of value 1
``range``      codIRange before the bin, 256 to 510
``range_next`` codIRange after the bin and its renormalization, 256 to 510. For an
               LPS this is the pre-normalized rLPS.
``shift``      Renormalization shift of the bin, 0 or 1 for an MPS, 1 to 6 for an LPS
               and 7 for a terminate bin of value 1
============== ====================================================================

Bypass merge
~~~~~~~~~~~~

Every regular or terminate bin carries ``bypass_count``, the number of bypass bins that follow
it in the slice. ``alr_cabac_merge`` keeps up to 16 bypass bins in a buffer, oldest first, and
refills it with a whole bypass group whenever it holds 8 or fewer. Each cycle it forms one
segment from the group at the head of the stage 2 results: a leading run of bypass bins still
owed to the last bin of the previous segment, then the next regular bins of the group in order,
each followed by its own run. A segment holds at most 8 bypass bins and only those already in
the buffer. A run that does not fit is cut, and its rest leads the next segment. A segment also
ends after the bin that closes a macroblock and its run, so every macroblock ends at the end of
a segment. A group leaves the FIFO when its last bin and that bin's run are taken. A slice
token forms a segment of its own.

While the FIFO holds nothing ahead of it, a group of results is offered to the merge in the
cycle it leaves stage 2, and it is written to the FIFO as well. If the merge takes the whole
group in that cycle, the copy is popped in the next cycle and is never offered again. The
write enables of the FIFO therefore do not wait for the merge's late decision. Slice tokens
always pass through the FIFO, because their valid comes late from the front.

Low update
~~~~~~~~~~

Low is kept as a 10-bit register, and the bits shifted out above it form the stream. Over a
segment every regular bin adds its addend before its shift, and every bypass bin shifts once and
then adds the range when its value is 1. With ``S`` the total shift of the segment, the new
value is ``(low << S) + T``, where ``T`` is the sum of every addend moved up by the shifts that
follow it. ``T`` does not depend on low, and its carry-save pair is formed ahead of the loop in
the cycle after the merge issues the segment:

============ ==================================================================================
Stage        Work
============ ==================================================================================
Reduce       Addend ``range - rLPS`` of every LPS (``rLPS`` is the range after the bin shifted
             right by its shift), the value of every bypass run times its range, the position of
             every term and ``S``. A terminate bin of value 1 takes 2 more shifts for the flush.
             Every term is moved to its position, and the nine terms are reduced to two by
             carry-save adders
Update       ``(low << S) + T`` by one add of the shifted low and both words of the pair. Bits 9
             to 0 are the new low, the only loop of stage 3, and bits 45 to 10 are the chunk
============ ==================================================================================

The chunk holds the ``S`` new bits of the stream, oldest first, and one bit above them that is
the carry into the bits written earlier. ``S`` is at most 35 (three LPS bins of 6 shifts, a
terminate bin of 7 with its flush of 2, and 8 bypass bins), so ``T`` has 46 bits.

A segment without an LPS and without a bypass bin of value 1 has ``T = 0``, so its chunk is
the top ``S`` bits of low. Such a segment with ``S`` of at most 15 is passed to the emit stage
from the reduce stage, one cycle early. The chunk in front of it, if any, goes in the same
cycle, and the emit stage takes the two as one chunk of both shifts, which must not exceed 35.
The chunk in front must belong to the same macroblock and must not end the slice. The last
segment of a macroblock with only MPS bins therefore reaches the verdict one cycle sooner.

Outstanding bits
~~~~~~~~~~~~~~~~

``alr_cabac_emit`` holds the bits that a carry can still change: the newest 0 of the stream
(the head) and the run of 1s after it, counted in a 33-bit register. Everything before the head
is final. For each chunk, where ``k`` is the number of 1s after the newest 0 of the chunk:

====================== ====================================================================
Chunk                  Bits made final, and the new pending bits
====================== ====================================================================
No carry, holds a 0    Head, run of 1s, chunk bits before its newest 0. New head is that 0
                       with ``k`` 1s
No carry, all 1s       None. The run grows by ``S``
Carry, holds a 0       1, run of 0s, chunk bits before its newest 0. New head as above
Carry, all 1s          1 and all but the last 0 of the run. That 0 is the new head, followed
                       by ``S`` 1s
Flush (last segment)   Head, or 1 on a carry, the run, the whole chunk and the stop bit
====================== ====================================================================

The final bits of a segment leave as one descriptor: a lead bit, a run of its complement of up
to 2^33 - 1 bits, and a tail of up to 36 bits. The first bit of a slice is never written
(``firstBitFlag``). It is always the oldest bit of the first chunk with a shift, and it is
dropped from the tail or marked on the head that it becomes.

Bits per macroblock
~~~~~~~~~~~~~~~~~~~

A segment adds ``S`` bits to its macroblock, and one more for the stop bit of the flush. The
first segment with a shift after the slice start or after I_PCM samples adds one less, for the
dropped first bit (Encoding rules, Bits per macroblock). The count is reported with
``o_bits_valid`` once the macroblock's last segment leaves the emit stage, and saturates at
65,535.

Bit packer
~~~~~~~~~~

The packer takes up to 16 bits of a descriptor per cycle, lead first, then run, then tail, and
merges them with the up to 7 bits left from earlier descriptors, so it emits one or two bytes a
cycle. A long run or a long tail is taken over several cycles. At the slice end the remaining
bits are padded with zeros to a byte, then ``OUT_SLICE_END`` follows with the slice's bin count.
``data[0]`` is the first byte of an item in stream order.

=================== ======================================================================
Item kind           Fields
=================== ======================================================================
``OUT_SLICE_START`` ``slice``
``OUT_DATA``        ``count`` (1 or 2) and ``data``
``OUT_MB_MARK``     ``count`` (0 to 2) and ``data`` of the bytes before the end of
                    macroblock ``mb_addr``, ``tail`` (T(j)) and ``bin_count`` (bins of the
                    slice through the macroblock)
``OUT_SLICE_END``   ``bin_count`` (bins of the slice)
=================== ======================================================================

Macroblock marks
~~~~~~~~~~~~~~~~

The byte cap needs to know where every macroblock ends in the stream (Encoding rules, Byte
cap). The segment that closes a macroblock always leaves the emit stage as a descriptor, with
no bits when none became final, and the descriptor carries a mark with the pending bits and the
slice's bins through the macroblock. The pending bits are the head and the run of 1s after it.
The head is not counted when it is the dropped first bit, because ``B`` never counts that bit
once it is shifted out. The head is the newest 0 of the stream, so the
bits in front of it, which have all left the emit stage, are exactly ``P(j)``.

The packer sends the mark as an ``OUT_MB_MARK`` item in the cycle in which it finishes the
descriptor. The item also carries the bytes completed in that cycle, so a mark takes no cycle
of its own, and ``K(j)`` bytes of the slice have left before it. Its ``tail`` is the pending
bits plus the bits left in the packer, which is ``T(j)``. The bit count arrives late in the
cycle, so only its three bits are added, and the upper part of ``tail`` is chosen between the
pending bits and an increment formed ahead. For the last macroblock of a slice the slice end
descriptor carries the mark. It first sends ``OUT_MB_MARK`` with the padded last byte and a
``tail`` of 0, and then ``OUT_SLICE_END`` in the next cycle. ``mb_addr`` is counted in the
packer from ``first_mb`` of the slice start.

The pending bits saturate at 2^32 - 8, so that ``tail`` never wraps. A run of outstanding bits
that long needs more than 2^32 renormalization events in one slice.

FIFOs and counters
~~~~~~~~~~~~~~~~~~

The merge issues a segment only when the descriptor FIFO has room for it and every segment
already in stage 3, so the stages after the merge never stall and no ready signal crosses them.
The descriptor of the emit stage is counted from its register, before the abort gate. This
counts one descriptor too many in the cycle of an abort and never one too few.

====================== ======= ============ ===================================================
Storage                Depth   Width (bits) Reason
====================== ======= ============ ===================================================
Front head register    1       187          Group in use, shifted to lane 0
Regular group FIFO     7       187          Absorbs bursts of ``alr_se``
Bypass group FIFO      8       12           Absorbs bursts of ``alr_se``
Stage 2 result FIFO    2       156          Registered ready towards stage 2
Bypass buffer          16      1            A group can be added while 8 bins are taken
Descriptor FIFO        16      171          Seven segments in flight plus room to keep issuing
Item register          1       128          Packer item in front of the hold, see below
Output hold RAM        2048    18           Data without a verdict past the output FIFO and
                                            every item behind it, one item a word, two banks
Side FIFO              4       128          Marks and slice items behind held data
Output FIFO            4       128          Data of an isolated macroblock without a verdict,
                                            and one RAM read in flight
====================== ======= ============ ===================================================

=========================== ====== =========================================================
Counter                     Width  Reason
=========================== ====== =========================================================
Range                       9      256 to 510
Low                         10     Bits below the stream
Outstanding run             33     Renormalization events of the longest slice, see below
Run left in the packer      33     Same as the outstanding run
Bits of a macroblock        17     16-bit result and a saturation bit
Final bits of a macroblock  15     Saturating above ``MB_FINAL_LIMIT`` (16,000)
Commits ahead of the marks  6      Macroblocks between the emit stage and the hold
Bins of a slice             32     Saturating, at most about 2.4e9 in an 8K slice
Macroblock address          17     129,600 macroblocks at 7680 x 4320
Pending bits of a mark      32     Saturating at 2^32 - 8, see Macroblock marks
=========================== ====== =========================================================

The outstanding run never exceeds the number of renormalization events since the slice start,
because every event adds at most one to it. A coefficient level has at most 16 bits, so a
coefficient costs at most 16 regular bins (significance, last and 14 prefix bins) and 32 bypass
bins (31 of the UEG0 suffix and the sign). A regular bin shifts at most 6 times and a bypass bin
once, so the 384 coefficients of a macroblock give at most 49,152 events. With fewer than 1,000
events for the rest of the macroblock's syntax and 10 for the termination, a macroblock stays
below 2^16 events, and a slice of at most 129,600 macroblocks below 2^33 - 8. A counter of 33
bits can therefore never wrap. The same bound keeps a macroblock's bit count below 65,535, so
the saturation of ``o_bits`` is never reached with 16-bit levels.

Macroblock size limit
~~~~~~~~~~~~~~~~~~~~~

The coder applies the rule of Encoding rules, Macroblock size, on its own counts. The emit stage
keeps ``N(k)``, the bit count of the macroblock described under Bits per macroblock, and
``F(k)``, the bits of the macroblock's descriptors (lead bit, run and tail, less the two bits of
a flush that are written without PutBit). A macroblock passes a limit when ``N(k)`` exceeds
``MB_LIMIT_BITS`` (3,200) or ``F(k)`` exceeds ``MB_FINAL_LIMIT`` (16,000). Both counts only grow
within a macroblock, so the check is made on every segment and on every descriptor.

=================== === ====================================================================
Port                Dir Meaning
=================== === ====================================================================
``o_verdict_valid`` out One pulse per macroblock, in coding order, with no ready
``o_verdict_pcm``   out 0: the macroblock is committed. 1: it is aborted and must be sent
                        again as I_PCM
=================== === ====================================================================

A commit verdict leaves in the cycle in which the bit count of the macroblock (``o_bits_valid``)
leaves, that is, once its last segment has been counted. An abort verdict leaves one cycle after
the segment that passed a limit, together with that segment's descriptor, which is dropped. The
macroblock that follows an abort is its I_PCM form and is always committed. ``o_bits`` and
``OUT_MB_MARK`` are sent for committed macroblocks only.

An abort is carried out in three steps:

1. In the verdict cycle the emit stage returns its outstanding head and run, first-bit state,
   bit-count state, stream phase, slice bin count and macroblock address to the values saved at
   the last commit (or at the slice start).
2. In the next cycle both input FIFOs, the front, stages 1 and 2, the result FIFO, the merge and
   the low pipeline are emptied, the contexts and the range return to the values saved when the
   macroblock's first group was coded, and low returns to its value after the last committed
   segment. A group taken in the verdict cycle is dropped with the rest.
3. The packer finishes the descriptors already in the descriptor FIFO, whose data of the aborted
   macroblock goes to the hold. Once the FIFO is empty, the packer is between descriptors and the
   item register is empty, the packer's leftover bits return to the value saved after the last
   mark, and the held data is dropped.

``o_reg_ready`` and ``o_byp_ready`` are low from step 2 until the end of step 3. Step 3 takes as
many cycles as the packer needs for the descriptors of the aborted macroblock, usually a few, and
at most about 1,000 when a descriptor holds an outstanding run near the final-bit limit. A group
offered by ``alr_se`` may be withdrawn after an abort verdict.

An empty descriptor FIFO hands the emit stage's descriptor to the packer in the cycle it is made,
and keeps it only when the packer does not finish it in that cycle.

The output hold sits between the packer and the output FIFO. Every packer item is first placed
in a one-entry item register, whose ready towards the packer is high when it is empty or the
hold takes its item. The hold's own ready is formed from registers only, so the register passes
one item per cycle, and no path runs from the descriptor FIFO through the packer into the
enables of the hold RAM. The hold counts the commit verdicts that are ahead of the marks it has
taken. An ``OUT_DATA`` item taken while no commit verdict is ahead belongs to a macroblock that
can still be aborted, unless its commit verdict comes in the same cycle.

The output FIFO is built from registers and keeps a commit pointer of its own. While the RAM is
empty, every item enters the FIFO, and data that can still be aborted waits there behind the
commit pointer. A commit verdict moves the pointer, so the data of an isolated macroblock is
offered to ``alr_nal`` in the cycle after its verdict, with no RAM read in between. An item is
written into the hold RAM instead while the RAM holds anything, or while the FIFO is full and
holds data that can still be aborted, because the rest of that macroblock must be taken before
its verdict can come. A word read from the RAM is committed and enters the FIFO. An item taken
into the FIFO, or a word read from the RAM, while the FIFO is empty is offered to ``alr_nal`` in
the same cycle and is kept only if it is not taken. Data taken in the cycle of its commit verdict
enters the FIFO committed but is not offered in that cycle, because the verdict comes late from
the limit compare. A mark or slice item in the RAM is a flag word, and the item itself waits in
a side FIFO of 4 entries.

The RAM keeps a commit address. Everything written while the packer's macroblock is committed
lies in front of it, and a commit verdict or a slice item moves it to the write address. Every
entry in front of the commit address is read out at one entry a cycle while the packer goes on
writing, so the packer never waits for held data. The RAM is two banks of ``alr_ram_sp``
(1,024 words of 18 bits each, four 256x32 fakeram macros each) selected by the parity of the
entry address, so a read and a write meet on one bank only when their parities agree, and the
write then waits one cycle. The write, commit and read addresses carry one bit above the RAM
address, so a RAM whose 2,048 words are all in use is told from an empty one, whether its words
are committed or not. An abort moves the write address back to the commit address, and the
write pointer of the output FIFO back to its commit pointer. A mark
is made no earlier than the cycle in which its macroblock is committed, and slice items lie between macroblocks,
so neither ever belongs to an aborted macroblock. The 2,048 words hold at least 2,048 bytes.
A macroblock without a verdict leaves at most ``MB_FINAL_LIMIT`` bits in the hold
(``MB_LIMIT_BITS`` of its own and the ``MB_RUN_SAFE`` of the longest run that can become final
in it, Encoding rules, Safe weight), which with the packer's leftover bits and the item in
the register is less than ``MB_FINAL_LIMIT / 8 + 16`` bytes, so the hold never stops the
packer before a limit is passed. The I_PCM form that follows an abort is committed towards the
hold in the cycle after the held data is dropped, and its own commit verdict is not passed to
the hold. Its flush releases the outstanding run in front of it, which has no bound, and that
output must never wait for a verdict in the hold.

An I_PCM macroblock arrives as its ``mb_type`` bin, a terminate bin of value 1 with ``mb_end``
clear, 384 ``REG_PCM`` entries and the ``end_of_slice_flag`` terminate bin. The terminate bin is
flushed exactly like the end of a slice, stop bit included. Each ``REG_PCM`` entry travels as a
token segment of its own through stage 3, one a cycle, and the emit stage turns it into a
descriptor with an eight-bit tail. The first one is marked, and the packer pads its leftover bits
with zeros to a byte before it. After the entry with ``bin`` set, the range is set to 510, low to
0, the outstanding run to 0 and the first-bit state as at a slice start, and the contexts are
kept. The bit count of the macroblock adds 8 per sample and the padding, which the emit stage
takes from the stream phase (the bits of its descriptors since the slice start, modulo 8). The
flush leaves no bit that a carry can reach, so the mark of an I_PCM macroblock has no pending
bits other than those of its ``end_of_slice_flag``, and the bytes in front of the samples are
final.

The restore drops everything upstream of the emit stage, so the bins of the next macroblock
must not arrive before the verdict of a macroblock that can still be aborted. ``alr_se`` awaits
the verdict of every macroblock above ``MB_LIMIT_SAFE`` and of every macroblock that ends
while ``o_run_long`` is high, and marks the last entry of such a macroblock with ``waited``.
``o_run_long`` is registered from the emit stage's outstanding run and is high while that run
is at least ``RUN_LONG`` (8,192). The outstanding run in front of a macroblock can exceed the
run at the emit stage by the renormalizations of the bins still between the generator of
``alr_se`` and the emit stage, plus those of the two cycles by which the flag lags:

======================================= ======================== ===========
Bins in front of the emit stage         Where                    Shifts
======================================= ======================== ===========
100 regular and terminate bins, at most ``alr_se`` queue and         700
7 shifts each                           transfer, input FIFO,
                                        front, stages 1 and 2,
                                        result FIFO
216 bypass bins, 1 shift each           ``alr_se`` queue and     216
                                        transfer, input FIFO,
                                        merge buffer
7 segments, at most 35 shifts each      Low pipeline             245
2 segments                              Flag register and lag    70
======================================= ======================== ===========

The run in front of a macroblock that is not awaited is therefore at most 8,191 + 1,231, below
``MB_RUN_SAFE`` (12,800), so such a macroblock is never aborted. The terminate bin of a flush
ends the run, so its 9 shifts never add to it. An assertion checks that every abort verdict
belongs to a macroblock whose end has not yet passed the front or whose last entry carries
``waited``.

Abort, idle and clock enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_flush`` clears every FIFO and every control register in one cycle, so ``o_idle`` follows in
the next cycle. ``o_busy`` is high only in a cycle in which a step can be taken: an input
transfer into a FIFO with room, a run or token from the front, stage 1 or 2 with work whose
result is not blocked by a full result FIFO, a segment issued or in flight in stage 3, a
descriptor or bit count leaving the emit stage, a descriptor taken by the packer while the
item register can take its item, an item moved from the item register into the hold, and an
item taken by ``alr_nal``. Work held up by ``alr_nal`` therefore
needs no clock until ``alr_nal`` takes an item. A bypass bin waiting for its regular bin keeps
no clock either, and neither does a group of regular bins waiting for the bypass bins owed to
the bin before it. Between slices the packer keeps up to 7 bits, which need no clock. A
verdict, each step of an abort and every read of the hold RAM are clocked.

Stage 3 (the merge, the low update, the emit stage, the descriptor FIFO and the packer) is
clocked by its own work, whatever the stages before it hold. A segment issued or in flight
moves on in the next clocked cycle, so the last segments of a macroblock leave without the bins
of the next one. The bit count and the mark of macroblock n do not wait for a bin of macroblock
n + 1, and the last bytes and the bin count of a slice do not wait for the next slice. Under
target-bits rate control in a frame one macroblock wide, the QP of macroblock n + 1 waits for
the bit count of macroblock n. A cycle with ``o_bits_valid`` high and a cycle in which
``alr_nal`` takes an item are clocked, because the unit on the other side sees each of them
once.

Timing
~~~~~~

``alr_cabac`` was synthesized as a whole with ``make synth SYN_UNIT=cabac`` at the slow corner
(ASAP7, ``CORNER = WC``) against the 1.876 ns period with 40 ps of clock uncertainty, before
placement, with the project's ``syn/config.mk`` and ``syn/constraint.sdc``. Ports have 30% of
the period as input and output delay. The slack of each block is the one that the target
prints, from the run made on the present RTL.

============================================= =========================== ===============
Endpoints                                     Block                       Setup slack
============================================= =========================== ===============
Stage 2 range register and results            ``u_hpc.u_range``           +144.9 ps
Stage 1 window                                ``u_hpc.u_window``          +40.7 ps
Context memory and its snapshot               ``u_hpc.u_ctx``             +315.8 ps
Front                                         ``u_front``                 +683.1 ps
Bypass merge                                  ``u_merge``                 +224.8 ps
Low update, reduction and update              ``u_low``                   +399.9 ps
Emit stage, limit counts and verdict          ``u_emit``                  +217.8 ps
Bit packer and marks                          ``u_pack``                  +424.9 ps
Output hold and output FIFO                   ``u_hold``                  +459.2 ps
Descriptor FIFO                               ``u_desc_fifo``             +370.1 ps
Regular group FIFO                            ``u_reg_fifo``              +557.0 ps
Item register, other FIFOs, control, ports    ``alr_cabac``               +194.2 ps
Worst, output ports included                                              +40.7 ps
============================================= =========================== ===============

The timing target is met with no failing endpoint. The netlist has 151,511 cells and
21,391 um2, and the hold RAM maps onto eight ``fakeram7_256x32`` macros. The worst path runs
from the entries of the regular input port, which the front uses while its head register is
empty, through the lane select and the context read into the stage 1 window. An OpenSTA query
of the same netlist with the input ports left out gives +245.0 ps as the worst path from a
register into the window, from the valid flag of the head register, which drives the lane
select. The worst path outside ``alr_cabac_hpc`` runs from the packer's start flag to ``o_busy``
(+194.2 ps), and the emit stage's worst path starts at the reduce stage of the low update, from
which a segment without addends is joined (+217.8 ps).
Earlier runs missed on two paths, both fixed in the RTL:

* The enable of the hold RAM missed by 161.1 ps on a path from the descriptor FIFO through the
  packer's item and the hold's write decision to ``ce_in`` of the macros. The item register now
  ends that path in front of the hold.
* ``o_busy`` missed by 143.5 ps on a path from the final-bit count of the emit stage through the
  abort gate of the descriptor push into the credit check of the merge and its busy flag. The
  credit now counts the emit stage's registered descriptor valid.

The hold slack before clock tree synthesis is -11.1 ps. The target does not print its path, and
hold is not judged before the clock tree is built. Placement, routing and the fast corner have not
been run on this unit.

Throughput
~~~~~~~~~~

Both figures are measured by ``make test`` (``top.perf``), whose targets are at least 3 bins
per cycle at QP 22 and an enable duty of at most 70% at QP 37. The bins per cycle count
regular, terminate and bypass bins over the cycles in which a bin channel is valid or
``alr_cabac`` is busy. The enable duty is the share of the frame interval in which the clock
gate of ``alr_cabac`` is enabled, with the share of the encode time alone in parentheses. Each
QP takes the 16 frames of the throughput list (verification manual, Throughput frames).

=== ==================
QP  Enable duty
=== ==================
12  94.4% (95.4%)
22  90.9% (93.5%)
27  86.2% (90.2%)
37  75.5% (83.3%)
51  53.4% (67.4%)
=== ==================

At QP 22 the coder takes 3.69 bins per cycle, so that target is met. The duty target at QP 37
is missed. Nine of the 16 frames at QP 37 are bound by entropy coding, among them
``uniform_37`` with 1,448.5 bins per macroblock at 4.39 bins per cycle and ``quadrants_37`` with
552.4 at 3.92, and the coder is clocked for most of their window. The other seven are bound by
the pixel pipeline and carry 10 to 79 bins per macroblock (``mandelbrot_37`` 78.8 at 2.86 bins
per cycle). A clocked cycle always takes a step (see Abort, idle and clock enable), and most
take a transfer from ``alr_se``, so the clocked cycles of a frame bound by the pixel pipeline
follow the rate at which ``alr_se`` forms the bins of a macroblock, plus the cycles in which
the last segments of each macroblock pass stage 3 on their own.

A macroblock of ``flat128_37`` that arrives alone, with 10 bins in three groups from
``alr_se``, keeps the clock on for 11 or 12 cycles: three transfers, three or four stage 2
results from the cycle after the last transfer, the last segment one cycle after the last
result, three cycles from the last segment to the verdict, and one cycle in which the item
register passes the macroblock's mark to the hold, which offers it to alr_nal at once. A data
item that waited for the verdict in the hold's output FIFO goes out first and adds a cycle. A
last segment of MPS bins and bypass bins of value 0 reaches the verdict a cycle sooner, because
the low update joins it to the chunk in front of it. The fourth result comes from the hybrid
path coverage, which codes four bins in one cycle only when one of them is an LPS, so ten bins
that are all MPS take four groups.

The range coder alone is measured by ``cabac_hpc.qp22`` on the model's bins at QP 22 for the
contents of ``dv/tests/cases/cabac_hpc.txt``, with a testbench stand-in for stage 3 that takes
at most 8 bypass bins a cycle, the bypass bins of a group being those that follow its regular
bins. It gives 3.365 regular and terminate bins per coding cycle and 4.014 bins per cycle
with the bypass bins (291,153 regular and terminate, 63,995 bypass), where no group reaches past
the end of a macroblock (3.401 and 4.042 while groups could). The test fails when the second
figure is below 3.

Assertions
~~~~~~~~~~

The RTL checks that every stage 2 result has a range within 256 to 510 where it enters the
merge, that the outstanding run stays
below 2^33 - 8 and below the events of the slice, that a carry always finds a 0 to take it,
that the first bit of a slice is a 0, that the shift and chunk of a segment fit their widths,
that the bypass buffer holds no bit beyond its count and never gives more bins than it holds,
that a slice token meets no half-taken group, that only a slice start is accepted outside a
slice and no bin follows the terminate bin that ends it, that the descriptor FIFO never
overruns, and that every input and output group is held while stalled (except a group
withdrawn after an abort verdict). For the macroblock size limit they check that the hold RAM
never overflows, that no data item of a macroblock without a commit verdict passes the hold,
that held data is read only after its commit and dropped only before it, that no mark leaves
before its commit, that an I_PCM macroblock stays below the bit limit, that no verdict,
descriptor or bit count leaves while an abort is carried out, that the contexts are saved only
outside initialization and restore, that an abort verdict never belongs to a macroblock whose
verdict ``alr_se`` does not await, that the packer is restored only between descriptors, and
that every sample byte stays with its segment through the low update. The properties proved
on stage 3 run as concurrent assertions as well, as listed under Proved properties in
simulation.

Verification
~~~~~~~~~~~~

The testbench ``dv/unit/cabac/tb_cabac.sv`` drives random regular, bypass and terminate bins
from ``cabac_ref``, a C coder written from clause 9.3.4 of the standard, with random gaps on
both input channels and random and long stalls on the output, and compares every byte, every
slice end and every bit count with it. Every mark is compared too: the macroblock address, its
place after exactly ``K(j)`` data bytes, ``T(j)`` and the slice's bins through the macroblock.
``cabac_ref`` finds ``P(j)`` from the bits it has written and its outstanding count, without
the emit stage's notion of a head. The coder runs on a clock gated by its own ``o_busy``,
so a busy flag that drops while work is pending fails the comparison. Aborts alternate between
a flush and a reset. The testbench also checks the bypass order at the merge: every run must
continue the bypass stream, a regular bin may leave only once the bypass bins of the bin before
it are out, and the bins of a group leave once each and in order. Every transfer into stage 1
must hold the regular bins of the groups sent from where the previous run stopped, through the
next slice token, the bin that closes a macroblock or the end of the group, whichever comes
first, with their values, contexts, bypass counts and macroblock ends. Each variant prints the bins
coded per cycle with bins in the coder or offered to it, with the cycles held by the output and
the cycles in which the merge waited for bypass bins beside it. These figures depend on the
random stalls of the variant and are not a throughput target.

``cabac_ref`` also applies the macroblock size limit. A macroblock whose ``N(k)`` or ``F(k)``
passes its limit is written to the trace twice: first as sent, marked as an attempt, then in its
I_PCM form with random samples, which is what the expected stream holds. The testbench behaves
as ``alr_se``: it sends an attempt until its abort verdict arrives, withdrawing a group it still
offers and skipping the rest of the attempt on both channels, and then sends the I_PCM form. After
an attempt both drivers wait for its verdict. After every macroblock whose weight ``2R + B`` is
above ``MB_LIMIT_SAFE`` or whose ``P(k)`` is above ``MB_RUN_SAFE`` the regular driver waits for
its verdict, while the bypass driver goes on with the next macroblock as ``alr_se`` does, and the
macroblock's last entry carries ``waited``. For a macroblock of the second kind ``o_run_long`` must be high
once its last entry has been taken. The testbench checks that each attempt gets an abort
verdict and every other waited-for macroblock a commit verdict, and counts the aborts. Slices 0,
1, 2 and 3 of every five carry a macroblock forced above the limit in first, last and middle
position and in a slice of one macroblock, and the random macroblocks of up to 600 bins pass the
limit now and then. Flushes and resets are applied in slices without such macroblocks.

============ ===================================================================
Variant      Stimulus
============ ===================================================================
``stall``    12 slices, 25% bypass bins, 30% stalls, aborts
``stream``   16 slices, no stalls
``slow``     10 slices, 75% stalls
``nobypass`` 10 slices, regular and terminate bins only
============ ===================================================================

In the first three, two slices each hold a directed run of 90 or 150 outstanding bits, and two
more build a long run over macroblocks of about 2,900 bits each whose bins never put a bit. In
slice 8 a run of about 8,700 bits becomes final in the first bins of a macroblock that later
passes ``MB_LIMIT_BITS``, so more than 1,000 bytes are in the hold when it is aborted and
dropped (design review case 20). In slice 9 a run of about 17,500 bits becomes final in a
macroblock of a few bins, which passes ``MB_FINAL_LIMIT`` and is aborted, and whose I_PCM form
then releases the whole run through the hold. The top-level tests have no such case. Their bins
come from the encoder's decisions on pixel frames, which cannot be steered bin by bin, and a run
of thousands of outstanding bits needs low to stay within ``512 - range`` and 512 through every
one of those renormalizations, which no test content is known to do.

The range coder has its own testbench, ``dv/unit/cabac_hpc/tb_cabac_hpc.sv``, which checks every
result of stages 1 and 2 against ``hpc_ref``, a C coder written from clauses 9.3.4.2 and
9.3.4.5, and a checksum of the context states at the end of every slice.

Formal proofs
~~~~~~~~~~~~~

The proofs use immediate assertions over registered history, read with ``FORMAL`` and
``SYNTHESIS`` defined, so they never see the shadow logic of the concurrent assertions. The
harnesses of the range coder and of the low update tie the abort inputs (``i_restore``,
``i_reinit``, ``i_snap`` and ``i_restore_low``) inactive, so these proofs cover
the coder without aborts and I_PCM samples. ``cabac_outstanding`` reads the emit stage with its
abort logic, and its bound also covers the saved outstanding run. ``cabac_pack_bit`` drives the
packer's restore input and the alignment in front of I_PCM samples freely. The
times are wall clock, from one run of each job on
this tree with ``dv/bin/run_formal``. The jobs ``cabac_merge``, ``cabac_low``,
``cabac_low_tree``, ``cabac_low_serial``, ``cabac_low_place`` and ``cabac_low_run`` were timed
while other work kept the machine's load average between 7 and 20 on its 8 cores. The present
``cabac_merge``, with its ``progress`` task, took 186 s of process time at a load average
between 8 and 10, and the present ``cabac_pack_bit`` was timed alone at a load average of about
17. In a run of every coder job two at a time at a load average of 34, an earlier form of
``cabac_pack_bit`` took 767 s. ``cabac_std_stream``,
``cabac_stream_segment``, ``cabac_emit_stream`` and ``cabac_low_product`` were timed in one run
of these four jobs, one at a time, at a load average between 16 and 20, and ``cabac_join``
with three solver processes (``sby -j 3``) at a load average between 10 and 13.

======================================= =============================================== ==========
Job                                     Property, engine and depth                      Result
======================================= =============================================== ==========
``cabac/cabac_outstanding``             ``alr_cabac_emit`` with any chunks. The         proved,
                                        outstanding run is at most the events of the    4 s
                                        slice and below 2^33 - 8. Induction of depth 2
                                        and a bounded check of depth 20, smtbmc yices
``cabac/cabac_merge``                   ``alr_cabac_merge`` with any groups of results  proved,
                                        and slice tokens, any bypass groups and any     131 s
                                        credit. Every bypass bin leaves in stream
                                        order, a regular bin leaves only after the
                                        bypass bins of the bin before it, the bins of a
                                        group leave once each, in lane order, each
                                        regular bin keeps the range, shift and LPS
                                        flag of its result, a bypass run takes the
                                        range left by the regular bin before it, and a
                                        segment holds at most 8 bypass bins. A token
                                        leaves as one segment of its own kind, slice
                                        and I_PCM fields, without bins, once the group
                                        before it is out, and every group or token
                                        leaves the coded FIFO with its last segment.
                                        The ``progress`` task adds that a head that
                                        has the credit and does not owe a bypass run
                                        with an empty buffer issues, that every
                                        segment takes at least one bin of the head's
                                        work and that the head leaves with its last
                                        bin. Induction of depth 1 in two tasks, smtbmc
                                        bitwuzla
``cabac/cabac_low``                     ``alr_cabac_low`` with any segments that meet   proved,
                                        the rules below. The terms formed from each     5 s
                                        segment are its addends, run products and
                                        positions and a total shift of at most 35, the
                                        reduce stage is the tree of
                                        ``cabac_low_tree``, and low, the bit above it
                                        and the chunk equal low shifted by the segment
                                        plus the carry-save pair. A segment passed on
                                        early has no addend and its chunk follows the
                                        chunk in front of it. Induction of depth 1,
                                        smtbmc bitwuzla
``cabac/cabac_low_tree``                The carry-save tree of seven three-to-two       proved,
                                        levels with any nine 46-bit terms, its pair     23 s
                                        added and any tenth word added to that, equals
                                        the sum of all ten words formed column by
                                        column with a carry. Induction of depth 1,
                                        smtbmc bitwuzla
``cabac/cabac_low_serial``              The bin-serial update of low over any segment   proved,
                                        that meets the rules below equals the sum of    116 s
                                        low, the addends and the bypass bin values,
                                        each at the position that the low update
                                        uses. Induction of depth 1, smtbmc bitwuzla
``cabac/cabac_low_place``               For every bin of such a segment, the shifts     proved,
                                        after its add, counted bin by bin from the end  3 s
                                        of the segment, equal the position that the
                                        low update uses, and all shifts together equal
                                        the segment's total shift. No state, one step,
                                        smtbmc bitwuzla
``cabac/cabac_low_run``                 A run of up to 8 bypass bins coded one bin at a proved,
                                        time from a low of zero equals its range times  14 s
                                        its bins, the product that the low update
                                        forms. The check has no state, so its one step
                                        covers every range, length and value. smtbmc
                                        bitwuzla
``cabac_hpc/cabac_hpc_contexts``        Stage 1 and the context memory against the      proved,
                                        one-bin procedure. Induction of depth 1, smtbmc 87 s
                                        bitwuzla
``cabac_hpc/cabac_hpc_update``          Stage 2 against the one-bin procedure.          proved,
                                        Induction of depth 3, smtbmc yices              59 s
``cabac_hpc/cabac_hpc_range``           The range register never holds 511 and every    proved,
                                        result range lies in 256 to 510. Induction of   4 s and
                                        depth 4, smtbmc yices, and abc pdr              7 s
``cabac_hpc/cabac_hpc_miter``           Stages 1 and 2 against a one-bin-per-cycle      cover
                                        coder on 12 bins over 8 contexts. Cover,        reached,
                                        smtbmc yices, depth 16                          24 s
``cabac/onebin_arith``                  The one-bin reference coder under               proved,
                                        ``dv/formal/cabac/ref``: its range stays in     12 s
                                        256 to 510 and its outstanding count below the
                                        events of the slice. Induction of depth 6 and
                                        a bounded check of depth 40, smtbmc yices
``cabac/cabac_pack_bit``                ``alr_cabac_pack`` with any descriptors, any    proved,
                                        stalls of its output, any alignment and any     186 s
                                        restore between descriptors. One bit of the
                                        slice, at a place chosen freely, leaves in that
                                        place in the bytes with its value, or as a 0 of
                                        the padding after the last bit or in front of
                                        an aligned descriptor, and the slice ends on a
                                        byte boundary less than 8 bits after its last
                                        bit. A step that does not finish a descriptor
                                        takes 16 of its bits and gives a data item of
                                        two bytes. Runs of fewer than 1,000 bits and
                                        slices of fewer than 3,000 bits. Induction of
                                        depth 2, smtbmc bitwuzla
``cabac/cabac_low_product``             Every run product of the low update, range      proved,
                                        times bins, equals the sum of its partial       7 s
                                        products, that sum moved up by any place from 0
                                        to 35 equals the sum of the partial products
                                        each moved up by it, and every partial product
                                        is the add of its bin in the bin-serial update,
                                        with the bin's value and at the run's position
                                        plus the bin's index. No state, one step,
                                        smtbmc bitwuzla
``cabac/open/cabac_miter``              ``alr_cabac`` against the one-bin coder on one  open
                                        slice of up to 12 bins, see Coder miter.
                                        Bounded check, abc bmc3
``cabac/cabac_std_stream``              The stream taken as a binary number, extended   proved,
                                        by the chunk of every bin, against the          55 s
                                        standard's encoder on the same bins, see Coder
                                        miter. Induction of depth 1 in two tasks,
                                        smtbmc bitwuzla
``cabac/cabac_stream_segment``          The same stream extended by the chunk of every  proved,
                                        segment equals it extended bin by bin.          42 s
                                        Induction of depth 1 and a cover of depth 24,
                                        smtbmc bitwuzla
``cabac/cabac_emit_stream``             ``alr_cabac_emit`` on any chunks that keep the  proved,
                                        stream within its code interval: its head, run  48 s
                                        of 1s and bits given are the pending and final
                                        bits of the stream, and one bit, chosen freely,
                                        has the value of the stream's bit. Induction of
                                        depth 1 in two tasks, smtbmc bitwuzla
``cabac/cabac_join``                    The glue of ``alr_cabac`` over stand-ins of     proved,
                                        the proved stages: the FIFO, the path to the    133 s
                                        merge and progress to it within 93 cycles, the
                                        path to the packer with one freely chosen bit
                                        and the bit count, the path through the hold,
                                        and progress from the merge's stand-in to the
                                        output by a rank, see Coder miter. Induction of
                                        depth 1, smtbmc bitwuzla, and bounded checks of
                                        depth 27 and 24 (the full hold), abc bmc3
``cabac/open/cabac_join``               Progress to the merge within 34 cycles by a     fails
                                        bounded check, abc bmc3
======================================= =============================================== ==========

The packer proof follows a single bit of the slice, so that no stream has to be stored. The
harness counts the bits of the descriptors handed to the packer and the bits of the bytes it
gives, and keeps the value of the followed bit once its descriptor arrives. The induction holds
because the harness also asserts how the packer's state follows these counts: the bits in the
accumulator and those of the descriptor in progress that are not yet taken add up to the
difference of the two counts, the accumulator holds nothing beyond its length and holds the
followed bit where the counts place it, and a descriptor in progress holds it too. The bounds on
runs and slices keep the counters of the harness at 12 bits. A run with the counters at 40 bits
and runs up to 2^33 - 2 bits had not finished after 9 minutes. With the lead bit of every
descriptor inverted in a copy of the packer, the job fails at the followed bit.

An aligned descriptor places its first bit at the next multiple of 8 in the harness's count, and
the bits skipped are 0s. While such a descriptor waits for its padding byte, the padding still
owed counts with the bits not yet taken, and the followed bit, when it lies in the padding, is a
0. A restore is allowed whenever the packer is between descriptors and none is offered, as in
``alr_cabac``. The harness saves its bit counts and what it knows of the followed bit whenever
the packer saves its accumulator, that is at every mark and at the slice tokens, and returns to
them on a restore, because the hold drops the bytes given since the mark. The invariants tie the
packer's saved accumulator to the saved counts in the same way as the live one. Before the
alignment and the restore were added to the harness, the induction failed at step 2, because
an unreachable state with a pending alignment was not excluded.

The bypass-order proof marks one bypass bin, chosen freely once per trace, with the value 1 and
gives every other bypass bin the value 0. The merge never looks at bin values, so a bin taken
out of order would show as the mark in the wrong place. Bins are numbered modulo 256, far more
than the 16 that the bypass buffer holds. The induction holds because the testbench also
asserts how the merge's state follows the bins already checked: the buffer holds the next bins
of the stream and nothing above its count, the run still owed, the lane reached in the head
group and the range of the last regular bin equal their counterparts in the testbench, and a
group that is partly taken has been at the head since the cycle before, and the coded FIFO
pops only in a cycle that issues a segment.

Slice tokens of every kind (slice start, slice end and I_PCM sample) may stand at the head of the
coded FIFO between two groups, with any slice and sample fields. The segment of a token must
carry the token's kind and fields, no bin, bypass run, flush, stop or macroblock end, and must
leave while the harness owes no bypass bin and no lane of a group, that is after every bin of
the group before it and before any bin of the group behind it. The head must leave the FIFO in
the cycle that issues its last segment (at once for a token) and in no other. A slice start sets
the harness's range back to 510, as it does the merge's. ``i_flush`` is not driven in this job,
so a restore after an abort is not covered. Copies of the merge whose token stays at the head
after its segment, whose token segment drops the last-sample flag, and which takes only the
slice start for a token each fail the induction step. The outstanding proof assumes a slice has fewer than
2^33 - 8 renormalization events, which the bound above gives.

``cabac_low`` assumes segments that follow the rules below. For the segments that the merge
issues they follow from ``cabac_merge``, the stage 2 proofs and the input rules of the range
coder:

* every range, the range after every bin and the lead range lie in 256 to 510, and the rLPS of
  an LPS (its range after the bin shifted right by its shift) is below its range,
* a regular bin shifts at most 6 times, and a bin with the flush is an LPS with a shift of 7,
* at most one bin of a segment has the flush,
* the runs hold at most 8 bypass bins together, no bit of a run lies above its length, and an
  empty slot has no run and no flush,
* a slice token carries no bins.

With these rules ``cabac_low`` proves the shift bound of 35 that ``cabac_outstanding`` assumes,
so the outstanding run of the final coder stays below 2^33 - 8 for every slice within the event
bound. The range of the final coder is the stage 2 range register, so ``cabac_hpc_range`` proves
that it stays within 256 to 510.

The low update is proved in parts that meet in sums of words. ``cabac_low`` ties the design to
the addends, run products and positions of each segment, its reduce stage to the tree, and low
and the chunk to low shifted by the segment plus the carry-save pair. ``cabac_low_tree`` shows
that this equals the sum of the shifted low and the nine terms. ``cabac_low_serial`` shows that
the bin-serial update equals the sum of the shifted low, the addends and every bypass bin's
value at the positions of the low update, and ``cabac_low_place`` that those positions are the
shifts that follow each bin in the standard's order. ``cabac_low_product`` proves that each run
product is the sum of its partial products, each the range moved up by the index of a bin of
value 1, and that these are the adds of the run's bins at the run's position plus their index.
It also proves, at every place from 0 to 35, that the sum of the partial products moved up by
that place equals the sum of the partial products each moved up by it, modulo 2^46, so the run's
term is the sum of the adds of its bins. The two sums hold the same words, and ``cabac_low_run``
also checks the product against the bins of the run coded one at a time. Low and the chunk after
every segment therefore equal the bin-serial update of clauses 9.3.4.2 and 9.3.4.4, with the
flush of a terminate bin as two more shifts.

In ``cabac_low`` the expected terms are formed from the same input as the design's terms, so
that equal logic is merged before the solver runs. The serial update of ``cabac_low_serial`` is
carried out one bit of one add per cycle, column by column and within a column bin by bin, with
a carry for every add, so that each induction step sees one full adder. Checks that compared
word-level forms directly did not finish: the terms against a bin-serial model in one
step was stopped after 3 minutes (smtbmc bitwuzla), a nine-term Horner evaluation against the
sum of its terms after 2 minutes (smtbmc yices), the carry-save pair against a chain of eight
adders ran past 5 minutes (smtbmc yices and smtbmc bitwuzla), and walks that took a whole
column or a whole bin per cycle were stopped after 3 to 6 minutes.

Proved properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every property of the stage 3 jobs that can be stated on a module's own signals is also a
concurrent assertion at the end of that module, and runs in the ``cabac`` tests and in every
top-level test. The shadow logic they need is placed under ``ifndef SYNTHESIS``. An assumption of a job on its input
becomes an assertion where the driving module sees it, so the rules that one proof takes from
another are checked in simulation too.

The merge keeps a copy of the last 32 bypass bins it has taken and compares every bin of every
run with it, where the proof follows a single marked bin. It also keeps the run owed, the next
lane and the range of the last regular bin, stepped by the segments it issues. The low update
carries each segment beside its stages and codes it bin by bin from the low of the update
stage, with the flush as two more shifts. Positions are counted one shift at a time from the
end of the segment, and each run value is its bins coded one at a time from a low of zero.

================================= ======================================== ====================================
Job                               Concurrent assertions                    Left to the proof
================================= ======================================== ====================================
``cabac/cabac_outstanding``       ``alr_cabac_emit``:                      None
                                  ``a_outstanding_limit`` and
                                  ``a_outstanding_bounded``. Its
                                  assumptions as ``a_shift_limit`` and
                                  ``a_slice_events``
``cabac/cabac_merge``             ``alr_cabac_merge``: ``a_bypass_order``, The equality of the merge's run
                                  ``a_regular_order``,                     owed, lane and range with the
                                  ``a_segment_fields``,                    harness's copies. It only
                                  ``a_segment_bypass``,                    strengthens the induction, and a
                                  ``a_buffer_stream`` and                  wrong value shows in the order or
                                  ``a_token_clean``. Its group rule as     fields of a later segment. The
                                  ``a_coded_count``                        kind, slice and sample fields of a
                                                                           token's segment and the pop of the
                                                                           head with its last segment, which
                                                                           no assertion of the merge checks
``cabac/cabac_low``               ``alr_cabac_low``: ``a_terms``,          None
                                  ``a_tree``, ``a_low_serial``,
                                  ``a_chunk_serial``,
                                  ``a_shift_bound`` and ``a_chunk_bound``.
                                  Its segment rules as ``a_segment_legal``
``cabac/cabac_low_tree``          ``a_tree`` on the terms of every segment The tree for any nine terms and any
                                                                           tenth word, which are free inputs of
                                                                           the harness
``cabac/cabac_low_serial``        ``a_low_serial`` and ``a_chunk_serial``  The walk of one full adder per step,
                                                                           which only serves the induction
``cabac/cabac_low_place``         ``a_terms`` (positions)                  None
``cabac/cabac_low_run``           ``a_terms`` (run values)                 Every range, length and value in one
                                                                           step, which are free inputs of the
                                                                           harness
``cabac_hpc/cabac_hpc_range``     ``alr_cabac_merge``: ``a_result_range``, None
                                  ``alr_cabac_hpc_range``:
                                  ``a_range_normal``
``cabac_hpc/cabac_hpc_contexts``  Input rules only: ``a_count_range`` in   Equality with the one-bin procedure
                                  ``alr_cabac_hpc_window``,                of the harness. In simulation
                                  ``a_bin_range`` and ``a_slice_order`` in ``cabac_hpc`` compares every result
                                  ``alr_cabac_hpc``                        with ``hpc_ref`` instead
``cabac_hpc/cabac_hpc_update``    As ``cabac_hpc_contexts``                As ``cabac_hpc_contexts``
``cabac_hpc/cabac_hpc_miter``     None                                     A cover trace, not a property
``cabac/onebin_arith``            None                                     The one-bin reference coder, which
                                                                           is not part of the design
``cabac/cabac_pack_bit``          ``alr_cabac_pack``: ``a_acc_clean``,     The followed bit and the counts of
                                  ``a_tail_length`` and                    the harness. The simulation queues
                                  ``a_restore_between``.                   every bit of every descriptor
                                  ``fv_cabac_pack_sva``, bound into the    instead
                                  packer by the ``cabac`` testbench:
                                  ``a_pack_stream`` and
                                  ``a_pack_slice_end``
``cabac/cabac_low_product``       ``fv_cabac_low_sva``, bound into the low None. The simulation checks the
                                  update by the ``cabac`` testbench:       product at the run's position
                                  ``a_run_product``                        against the sum of the adds of its
                                                                           bins on every segment
``cabac/cabac_miter``             ``tb_cabac_miter``: ``a_miter_bit``,     The free contexts. The simulation
                                  ``a_miter_slice``, ``a_miter_mb_bits``,  runs the design's own
                                  ``a_miter_deadline`` and                 initialization instead
                                  ``a_miter_commit``
``cabac/cabac_emit_stream``       ``tb_cabac_miter``:                      The followed bit and the counts of
                                  ``a_emit_stream_head``,                  the harness. The simulation follows
                                  ``a_emit_stream_given`` and              one bit a slice, at a random place.
                                  ``a_emit_stream_bit``. Its chunk rules   ``a_emit_std_*`` compare the same
                                  as ``a_carry_has_head`` and              chunks with the standard. The rule
                                  ``a_first_bit_zero`` in                  of 9 shifts in the segment with the
                                  ``alr_cabac_emit``, ``a_shift_bound``    stop bit follows from
                                  and ``a_chunk_bound`` in                 ``a_segment_legal``
                                  ``alr_cabac_low``
``cabac/cabac_std_stream``        None                                     All. The standard's encoder and the
                                                                           stream model are not part of the
                                                                           design. ``a_emit_std_*`` compare
                                                                           the emit stage with the standard
``cabac/cabac_stream_segment``    None                                     All, for the same reason
================================= ======================================== ====================================

Every new group was run once against a fault applied to a copy of the tree, never to the tree
itself, with ``cabac.stall``, and the miter's assertions with ``cabac_miter``. In the copies with
an order fault the testbench's own bypass-order check was turned off, because it reports the same
segment first. Where several assertions are named, the run was repeated with
``+verilator+error+limit+20`` to see all of them.
``a_shift_limit`` and ``a_slice_events`` were not faulted. A wrong shift meets ``a_shift_bound``
in ``alr_cabac_low`` first, and a slice of 2^33 - 8 events cannot be simulated.

============================================ ============================================================
Fault                                        Assertions that fired
============================================ ============================================================
Run window of a slot read one bin late       ``a_bypass_order``
Lane after a taken lane skipped              ``a_regular_order``
Lead range of every segment set to 510       ``a_segment_fields``
Segment budget of 9 bypass bins              ``a_buffer_stream``, then ``a_segment_bypass`` and
                                             ``a_bypass_order``
Bit set above the lead run                   ``a_segment_legal`` and ``a_segment_bypass``
Flush flag on an empty slot                  ``a_segment_legal`` and ``a_segment_fields``
New bypass group placed one bin late         ``a_buffer_clean`` and ``a_buffer_stream``
Range register of stage 2 started at 511     ``a_result_range``
Result count raised by 4                     ``a_coded_count``
Total shift without the lead run             ``a_terms``
Run value from bins shifted by one           ``a_terms`` and ``a_run_product``, then
                                             ``a_low_serial`` and ``a_chunk_serial``
Lead bit of every descriptor inverted        ``a_pack_stream``
Same fault, with ``cabac_miter``             ``a_miter_bit``
Majority term of the three-to-two adder cut  ``a_tree``
Carry word left out of the new low           ``a_low_serial``
Bit 0 of low cleared                         ``a_low_serial``
Carry out of the low update dropped          ``a_chunk_serial``
============================================ ============================================================

Coder miter
~~~~~~~~~~~

``cabac_miter`` runs ``alr_cabac`` itself against the one-bin coder ``fv_onebin`` of
``dv/formal/cabac/ref``, so the glue between the stages (input FIFOs, front, coded FIFO and token
order, the merge credit, descriptor FIFO, item register and hold) is the design's. The coder is
built with 8 contexts, input FIFOs of 2 groups, a descriptor FIFO of 8 and a hold of 16 words.
Both coders get the same slice of 1 to 12 bins. Each bin is a regular, bypass or terminate bin,
except that the first is a regular bin and the last is the terminate bin of value 1 that closes
the last macroblock. Any other regular or terminate bin may close a macroblock. A driver for each
coder (``fv_cabac_feed``) offers the slice on both channels in groups whose sizes are chosen
freely in every cycle and held until taken. The output channels are always ready.

One module is replaced. ``fv_cabac_ctx_free`` takes the place of ``alr_cabac_hpc_ctx`` and keeps
the contexts through the slice start, and the one-bin coder is built with ``FREE_INIT``, so both
coders start from the same free contexts instead of an initialization walk of 15 cycles. The
initialization is checked by the ``cabac_hpc`` testbench, which compares a checksum of the
contexts at every slice end, and by the Verilator run below.

A place in the stream is chosen freely, and the bit there must be the same in the bytes of both
coders (``fv_cabac_watch`` follows it). Once both slices have ended, the number of stream bits,
the bin count of the slice and the number of macroblock bit counts must agree, and so must the
bit count and address of one freely chosen macroblock. No macroblock may be aborted.

Before the coder saved its contexts at a macroblock's first group, its first byte left about 18
cycles after the reset at the earliest, and the bounded check passed step 19 but did not finish
step 20, about the first step at which a followed bit can be compared (runs below). On the
present coder, frame 18 took 2 min 9 s with the AIG and frame 19 had not finished 12 min later,
and a slice took up to 23 cycles in the Verilator run below. The job is therefore kept under
``dv/formal/cabac/open`` and is not part of ``make formal``, and the requirement of a miter over
12 bins is not met. The split of the statement into parts, the three further jobs under
``open`` and what each has shown are described under Formal proofs in the verification manual.

=========================== ================ ======================================================
Run                         Engine           Result
=========================== ================ ======================================================
Depth 20                    abc bmc3         No failure, 139 s, of which 2 min went to reading the
                                             design and writing the AIG
Depth 24                    abc bmc3         Frame 19 after 6 min 4 s, frame 20 not finished 9 min
                                             later
Depth 30, groups of 4       abc bmc3         Frame 19 after 98 s of solver time, stopped 90 s later
entries and 8 bypass bins                    without frame 20
Cover of the end of a       smtbmc yices     Reached step 17 after 1 min 24 s, stopped 1 min later
12-bin slice                                 during step 17
=========================== ================ ======================================================

Other work kept the machine's load average between 20 and 30 on its 8 cores during these runs,
so the times vary with the load.

Every form of the miter stalls a few steps after the first byte can be compared, where the solver
has to show that bits placed by shifts of data-dependent length are the one-bin coder's bits.
Stand-ins for stages 1 and 2 (the one-bin procedure of ``cabac_hpc_update`` applied to each
group) and for the low update (the bin-serial update) did not help. With them, frame 16 took
12 s of solver time and frame 17 had not finished 2 minutes later. Closing the miter needs induction invariants that tie the
emit stage's head and run of ones to the outstanding count of the one-bin coder, as
``cabac_pack_bit`` ties the packer's accumulator to its bit counts, so that each step is checked
alone. Such invariants now prove the emit stage against the standard's encoder for any
segments, in three jobs that meet in the stream read as one binary number (Verification, Coder
miter, part b). They replace an earlier bounded harness of the emit stage and the packer
against that number, which reached step 8.

The ``cabac_miter`` testbench (``dv/unit/cabac_miter``) runs the same harness in Verilator with
the design's own stages 1 and 2, context memory, initialization and low update, a SliceQP drawn
from 0 to 51 for each slice and random group sizes on both coders, with the properties of the
job as the concurrent assertions ``a_miter_bit``, ``a_miter_slice``, ``a_miter_mb_bits``,
``a_miter_deadline`` (both slices end within 160 cycles) and ``a_miter_commit``. A run of 4,000
slices compared 70,824 stream bits, of which the followed bit fell inside the stream in 1,678
slices. The longest slice took 43 cycles including the initialization of the one-bin coder (15
rows of 32 contexts), and the four-bin coder took up to 23 cycles without its own
initialization (53 cycles before it saved its contexts at a macroblock's first group). This is
a simulation with random inputs and does not replace a proof.

Bitstream writer
----------------

``alr_nal`` starts every slice with its header, preceded by the SPS and PPS when the slice is
the first of its frame, sends the coder's bytes after the ``cabac_alignment_one_bit`` run, and
closes the frame after its last slice. All bytes pass through one emulation prevention stage
into a beat assembler and the AXI write manager.

===================== ========================================================================
Module                Contents
===================== ========================================================================
``alr_nal``           Slice sequencing, ``cabac_zero_word`` padding, stream counts, FIFOs, idle
                      and busy
``alr_nal_hdr``       Start codes, NAL headers, SPS, PPS and slice header, bit writer
``alr_nal_epb``       Emulation prevention, two bytes in and up to three out per cycle, frame
                      and slice NAL byte counts
``alr_nal_beat``      Assembles 8-byte beats and closes chunks of at most one burst
``alr_nal_axi``       Burst issue, write data, responses, ring pointer and frame reports
===================== ========================================================================

Headers
~~~~~~~

The header generator walks a fixed list of steps. A step is a raw byte (start code or NAL
header), a field of at most 33 bits, or an alignment run. Fixed runs of flags and zero-valued
Exp-Golomb codes are merged into one field. An Exp-Golomb field is its value plus one, right
aligned, with a length of twice the position of its top bit plus one, so no leading zeros are
stored. The longest field is ``first_mb_in_slice`` at 129,599, 33 bits long. Fields go into a
41-bit accumulator that gives out one byte per cycle. A slice header takes about 20 cycles,
and a slice header with the SPS and PPS in front of it about 55.

Emulation prevention
~~~~~~~~~~~~~~~~~~~~

The escaper keeps the number of zero bytes just written (0 to 2). A byte of at most 03 after
two zeros is preceded by 03. Start codes and NAL header bytes pass unchanged and clear the
count, so escaping covers each NAL unit's payload after the header byte, and runs across the
boundary between the slice header and the coder's bytes. Two input bytes can need at most one
03, so three bytes leave per cycle at most. The coder's data of a slice ends in the byte that
holds the stop bit, which is never zero, so no 03 is owed at the end, and an assertion checks
this. The escaper also counts the bytes of the picture's slice NAL units after escaping, for
the bin limit.

Bin limit
~~~~~~~~~

The bins of every slice arrive with ``OUT_SLICE_END``. After the last slice of a frame the
writer forms ``3 * bins - 32 * bytes - 288 * macroblocks`` over two cycles, with 288 times the
frame's macroblocks prepared at the slice start, and then sends one ``cabac_zero_word`` as
``00 00 03`` for each 96 of the excess, subtracting 96 per word. The sum of bins has 34 bits and
the excess 40 bits, signed.

Stream count
~~~~~~~~~~~~

``alr_nal`` turns every ``OUT_MB_MARK`` into a ``cap_count_t`` on ``o_cap`` for the byte cap in
``alr_rc`` (Encoding rules, Byte cap). A mark passes the escaper with its bytes like a data
item. The escaper counts every byte of the frame after escaping, from the first start code on,
and the bytes of the frame's slice NAL units. While the mark is in the escaper's output register
these two counts are ``A(j)`` and ``X(j)``. A ``03`` owed in front of data byte ``K(j)`` is
inserted only when that byte arrives, so it is not counted. ``G(j)`` is the sum of the bins of
the earlier slices of the frame and the bins that the mark carries, formed when the mark is
taken from the coder.

================ ====================================================================
Field            Value
================ ====================================================================
``job``          Job slot of the frame
``mb_addr``      Macroblock ``j``
``bytes``        ``A(j)``
``tail``         ``T(j)``, as the coder gave it
``excess``       ``E(j) = 3 * G(j) - 32 * X(j)``, 40 bits, signed
================ ====================================================================

The count goes through two register stages, the first of which forms ``3 * G(j)`` and the
second the difference. The first stage takes a mark when it is empty or the second stage is
empty, so when ``alr_rc`` holds ``i_cap_ready`` low the mark stays in the escaper and the writer
stalls, and no count is lost. Counts are sent for every macroblock of every frame, capped or
not, in stream order. A flush drops the counts that have not been taken.

Beats and chunks
~~~~~~~~~~~~~~~~

The assembler places up to three bytes a cycle into the current 8-byte beat and starts the
next beat with the bytes that do not fit. A full beat is pushed with all strobes set. Beats
are grouped into chunks, and each chunk becomes one burst. A chunk closes after the beat that
ends at a 128-byte address boundary, after the last beat of the ring, and at the end of a
frame. Since 4 KB is a multiple of 128 and the ring base and size are multiples of 64, no
burst crosses a 4 KB boundary or the ring end, and a burst has at most 16 beats.

At the end of a frame the partial beat is pushed with strobes on its bytes only and its chunk
closes. The fill position stays in that beat, so the next frame writes the same beat again
with strobes on its own bytes. Such a beat starts a new burst, because one INCR burst cannot
address a beat twice.

=================== ============================================================
Chunk field         Meaning
=================== ============================================================
``addr``            Address of the first beat
``beats``           1 to 16
``bytes``           Bytes of the frame stream in the chunk, 1 to 128
``end_offset``      Ring offset after the chunk's last byte
=================== ============================================================

Ring writer
~~~~~~~~~~~

A chunk is issued when its bytes fit between the issue point and the host's read pointer,
with one byte kept free. The free count is ``(rdptr - issue - 1) mod size``, formed in two
register stages from the registered issue point and ``i_ring_rdptr``. The issue is held for two
cycles after the issue point moves and while the count catches up, so bursts are issued at
most every third cycle. Up to 4 bursts wait for their responses. The write data channel sends
the beats of issued bursts in order from the beat FIFO, which always holds them, because a
chunk is pushed after its last beat. A burst joins the data queue when it is issued and not
when its address is taken, so WVALID never waits for AWREADY and a subordinate that takes an
address only after its first beat is served. ``o_bready`` is high whenever the reset is not held, and
``o_awvalid`` and ``o_wvalid`` are gated by the reset.

A response moves ``o_ring_wrptr`` to the burst's end offset and adds its bytes to a committed
byte count. The assembler keeps the same count for the bytes it has taken. A frame's report
leaves once the committed count reaches the count at the frame's end, so it waits for the
response of every byte of the frame, whatever the order of the frame end and the last
response. Both counts are 32-bit and compared by a signed difference, which is exact because
less than a ring, at most 2^31 bytes, is ever in flight.

=================== ============================================================
Report field        Value
=================== ============================================================
``job``             Job slot of the frame
``start_offset``    Ring offset of the first start code byte of the frame
``bytes``           Bytes of the frame, from the SPS start code to the last byte
``status``          ``FRAME_CAP_REACHED`` when ``i_cap_reached`` of the job slot is
                    set as the report leaves, otherwise ``FRAME_COMPLETE``
=================== ============================================================

``alr_rc`` sets ``i_cap_reached`` of a slot when it reduces a macroblock of the slot's frame, long
before the frame's last byte reaches the writer, and clears it when the next frame of that slot
starts in ``alr_rc``. A slot is not used again before the report of its frame is acknowledged,
so the flag always belongs to the frame being reported.

``o_write_error`` is high for one cycle after every write response of SLVERR or DECERR, also
during an abort and after an earlier error of the frame. No report follows the first one until
the abort that ``alr_regs`` starts. The pointer still moves over the failed burst.

==================== ======= ============ ===================================================
Storage              Depth   Width (bits) Reason
==================== ======= ============ ===================================================
Beat FIFO            32      72           Two bursts of beats, so an open chunk never blocks
                                          the chunks before it
Chunk FIFO           8       77           Chunks waiting for ring space
Frame FIFO           4       98           One frame per job slot
Burst length queue   4       5            One per burst waiting for data
Response queue       4       40           One per burst waiting for its response
Count stages         2       151, 123     A count waits on ``i_cap_ready`` while the next one
                                          is formed
==================== ======= ============ ===================================================

=========================== ====== =========================================================
Counter                     Width  Reason
=========================== ====== =========================================================
Ring offsets, write pointer 32     Ring size up to 2^31
Stream positions            32     Wrapping, compared by signed difference
Frame bytes                 32     Frames below 2^32 bytes
Slice NAL bytes of a frame  32     As frame bytes
Bins of a frame             34     Sum of 32-bit slice counts
Excess for the bin limit    40     ``3 * bins`` and ``32 * bytes`` with sign
Header accumulator          6      Up to 40 bits held
=========================== ====== =========================================================

Abort and reset
~~~~~~~~~~~~~~~

With ``i_flush`` high the writer accepts no items, issues no new burst and drops the chunks and
frames it holds. A burst whose address is valid, including one issued in the cycle before the
flush, completes its handshake, the data of every issued burst is sent and every response is
awaited. The beat FIFO is emptied once no issued burst has beats left in it. When nothing is
outstanding the fill and issue positions are reloaded from ``o_ring_wrptr`` and the committed
count, and ``o_idle`` is high, so the next frame continues at the write pointer, in the partly
written beat if there is one. A reset clears every register and restarts the ring at offset 0.
``i_ring_restart`` does the same for the offsets and counts, and an assertion checks that no
burst is in flight when it comes.

Clock gating
~~~~~~~~~~~~

``alr_nal``'s ``o_busy`` is high only in cycles in which a register of the writer changes: an
item taken from the coder, a header step, a byte group passed through the escaper or into a
beat, a padding step, a count moving between its stages, a count taken by ``alr_rc``, a burst
issued, an address, data beat or response handshake, a frame report, an error pulse,
``i_ring_restart`` and the resynchronisation after an abort. A count waiting on ``i_cap_ready``
needs no clock. The clock
stays stopped while a slice waits for coder bytes, while bytes wait behind a full FIFO or a
stalled AXI channel, and while a chunk waits for ring space. The free space is recomputed from
``i_ring_rdptr`` two cycles behind it, so a chunk that waits for space wakes the writer in the
cycle in which ``i_ring_rdptr_moved`` is high and keeps the clock for the following cycle, in
which the free count catches up.

The header bit accumulator loads only when a field is placed or a byte leaves it. The registers
below load in every clocked cycle.

================================================= ================= ==========================
Register                                          Module            Reason
================================================= ================= ==========================
``state_r``                                       ``alr_nal``       Slice sequencing state
``step_r``, ``acc_length_r``, ``frame_start_r``,  ``alr_nal_hdr``   Header step and bit count,
``vcl_r``, ``out_valid_r``                                          output valid
``free_stale_r``, ``report_valid_r``,             ``alr_nal_axi``   Free-space wake-up, report
``write_error_r``                                                   and error pulses
================================================= ================= ==========================

``gap_r``, ``free_r`` and ``rdptr_r`` load in every clocked cycle in which a chunk is offered,
because the host may move its read pointer in any cycle. The wake-up takes
``i_ring_rdptr_moved``, a register output of ``alr_regs`` (see Interface, Units and the job
queue), so no path runs from ``i_ring_rdptr`` to ``o_busy``. A compare of ``i_ring_rdptr`` with
``rdptr_r`` only sets ``free_stale_r`` for the cycle after the move.

No move is lost. ``o_busy`` is high in the cycle of the pulse, and the clock gate latches its
enable in that cycle, so ``gap_r`` and ``rdptr_r`` load the new pointer on the edge that ends it.
``free_stale_r`` then keeps the clock for one more edge, on which ``free_r`` follows ``gap_r``. A
move while no chunk is offered, or during the two-cycle hold after a chunk arrives or a burst is
issued, is covered by the hold, because the three registers load on both of its edges. Once the
hold has ended, ``rdptr_r`` holds the pointer of the last edge, and the pointer cannot have moved
since without a pulse that would have woken the writer, so the compare sees a move in exactly
the cycles in which the pulse is high. An assertion checks that the pulse is high whenever the
compare sees a move once the hold has ended.

Writer timing
~~~~~~~~~~~~~

``alr_nal`` was synthesized alone with ``make synth SYN_UNIT=nal``, under the same constraints as
the coder, on the present RTL.

============================================= =========================== ===============
Endpoints                                     Block                       Setup slack
============================================= =========================== ===============
Sequencing, count stages and output ports     ``alr_nal``                 +206.5 ps
Burst issue, responses and reports            ``u_axi``                   +726.8 ps
Beat assembler                                ``u_beat``                  +561.9 ps
Beat FIFO                                     ``u_beat_fifo``             +704.2 ps
Escaper and its byte counts                   ``u_epb``                   +661.4 ps
Header generator                              ``u_hdr``                   +659.2 ps
============================================= =========================== ===============

The worst path runs from the kind of the coder's item (``i_out_item[126]``) through the slice
start decode, the busy of ``u_hdr`` and the OR of the busy terms to ``o_busy``, port to port, so
it has only 40% of the period. Inside ``alr_top`` both ends are registers. No path runs from
``i_ring_rdptr`` to ``o_busy``, and the wake-up from ``i_ring_rdptr_moved`` has +406.0 ps. The
netlist has 31,928 cells and 4,328 um2.

Every input reaches ``o_busy`` through a handshake or a decode of a few gates and that OR. The
beat assembler gates its take with ``i_flush`` and leaves its ready alone, and the header
generator applies a start after its step logic, so that ``i_flush`` and the coder's item do not
run through the escaper and the header steps into ``o_busy``.

Verification
------------

The writer's testbench ``dv/unit/nal`` computes the expected stream from the items it sends,
with its own header writer, escaping and ``cabac_zero_word`` rule, and compares every byte the
host model reads from the ring. ``dv/tb/alr_axi_wr_ring.sv`` is the AXI subordinate and host
model shared with the top-level testbench. It stalls every channel at random, injects errors,
and checks the burst attributes, 4 KB and ring-end crossings, strobe runs, data held until
ready, no valid during reset, writes only into free bytes, and reads only of bytes written
since they were last read. The header fields of the first twelve frames are parsed by
ffmpeg's ``trace_headers`` filter through ``dv/unit/nal/check_headers.py``, and every field
must match.

A second writer runs on a clock gated by its own ``o_busy``, with the same inputs. In every
cycle outside reset and flush the testbench checks that both give the same readies, idle and
busy flags, write pointer, reports and error pulses, and the same address or write beat while
it is valid. In every cycle outside reset ``o_write_error`` must be high exactly when a write
response with BRESP bit 1 was taken in the cycle before. The host's read pointer reaches both
writers after random holds of up to 40 cycles, so a chunk that waits for ring space often sees
a single move of it. Both writers get ``i_ring_rdptr_moved`` by the rule of ``alr_regs``, high
in the first cycle that shows a new pointer.

Every slice carries one mark per macroblock, at random byte positions and with random tails and
bin counts, some carrying bytes and some not, and the last one after the last byte. The
testbench finds ``A(j)`` in the bytes the host reads back from the ring: it locates the slice's
NAL unit by its start code, removes the emulation prevention bytes while it walks the payload,
and stops at raw payload byte ``H + K(j)`` (``H`` the slice header bytes it wrote), or at the
``03`` in front of it. ``X(j)`` is the same position less the bytes in front of the first slice
start code and four bytes per slice start code, and ``E(j)`` follows from the bins it sent.
Every count on ``o_cap`` is compared, in order, with these values. ``i_cap_ready`` is low in a
share of cycles equal to the stall setting and sometimes for 400 cycles at a time. About a third
of the frames get ``i_cap_reached`` set for their slot after their first slice starts, and their
report must have ``FRAME_CAP_REACHED``. A slot is used again only after the report of its
previous frame, as ``alr_regs`` does.

==================== ===========================================================================
Case                 Covered by
==================== ===========================================================================
Sizes and cropping   16x16, 1920x1080, 24x32 and 7680x4320 (last slice at macroblock 129,599),
                     plus random small frames
Header options       Deblocking on and off, chroma offsets -12, 0, 12 and random
Slices               One macroblock per slice and many
Escaping             ``00 00 0x`` at the start of the coder data, inside it and across beats,
                     the coder's carry run of zero bytes
Bin limit            A frame of one macroblock with 3,000 bins, padded with ``cabac_zero_word``
Ring                 4 KB ring placed across a 4 KB boundary, wraps, then a 16 KB ring
Full ring            Host stops for 6,000 cycles, writer stalls, then drains
Partial beats        Every frame end, and the next frame's burst starting inside the beat
Abort                Flush with bursts in flight, the next frame continues at the pointer
Write error          SLVERR on four bursts answered 600 to 1,200 cycles late, so that several
                     responses arrive before and during the abort the first one starts, one
                     pulse for each, no report
Errors in an abort   SLVERR on every burst owed a response when an abort starts, at least two
                     of them taken during the abort, one pulse for each
Reset                Reset with bursts in flight, an item in the first cycle after it
Stream counts        Every macroblock of every frame, 139,000 counts including the
                     7680x4320 frame, ``i_cap_ready`` stalls, counts of cut frames dropped
Report status        ``FRAME_CAP_REACHED`` and ``FRAME_COMPLETE`` by ``i_cap_reached``
==================== ===========================================================================

================================= ========= ===================================================
Run                               Result    Notes
================================= ========= ===================================================
``nal.stall`` (20% stalls)        pass      ffmpeg header check passes, 139,184 counts
                                            checked
``nal.bursty`` (60% stalls)       pass      ffmpeg header check passes, 139,139 counts
                                            checked
================================= ========= ===================================================

Lint (Verilator ``-Wall`` and slang) and the elaboration checks are clean for the writer.
