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

The first build codes one bin per cycle, regular or bypass, behind the two input channels of
the final design. The coder is the one of clause 9.3.4 of the H.264 standard. It is split into
a sequencer, four pipeline stages and a bit packer.

====================== =======================================================================
Module                 Contents
====================== =======================================================================
``alr_cabac``          Input FIFOs, descriptor and output FIFOs, credit check, idle and busy
``alr_cabac_seq``      Merges the two channels back into bin order, one step per cycle
``alr_cabac_ctx``      460 context states in flops, slice start initialisation, state update
``alr_cabac_lps``      ``rangeTabLPS`` lookup and pre-normalisation of the four candidates
``alr_cabac_arith``    Range stage, low stage, outstanding stage, bits per macroblock
``alr_cabac_pack``     Bit packer, one or two bytes per cycle
``alr_cabac_init_rom`` I-slice (m, n) table, generated
``alr_cabac_lps_rom``  ``rangeTabLPS`` and ``transIdxLPS``, generated
====================== =======================================================================

The two table files are written by ``dv/scripts/gen_cabac_tables.py`` from the I-slice columns
of tables 9-12 to 9-33 and from tables 9-44 and 9-45 of the standard. Contexts 11 to 59 and 276,
which an I slice never reads, hold (0, 0).

Input channels
~~~~~~~~~~~~~~

Each channel has its own FIFO of whole transfers, so ``alr_se`` can burst while the coder
works. The regular FIFO holds 8 groups of up to 4 entries and the bypass FIFO 8 groups of up
to 8 bins. The sequencer takes one entry or one bypass bin per cycle. After a regular entry it
takes exactly ``bypass_count`` bins from the bypass channel before the next entry, which
restores the bin order of the slice. A terminating bin of 1 is followed by a flush step that
the sequencer inserts itself.

================== =========================================================================
Step               Work
================== =========================================================================
``OP_INIT``        Slice start. Context initialisation, ``codIRange`` 510, ``codILow`` 0,
                   ``firstBitFlag`` 1, ``bitsOutstanding`` 0
``OP_BIN``         Regular bin with its context
``OP_TERM``        Terminating bin
``OP_FLUSH``       ``PutBit`` of ``codILow[9]``, then ``codILow[8]`` and the stop bit
``OP_BYPASS``      Bypass bin
``OP_END``         Slice end, pads the last byte and closes the slice
================== =========================================================================

The last step of a macroblock (its ``end_of_slice_flag``, the flush after it, or the last
bypass bin that follows it) carries a marker that closes the macroblock's bit count.

Pipeline
~~~~~~~~

================ ========================================================================
Stage            Work
================ ========================================================================
Sequencer        Picks the next step, registers it
Context          Reads the context, updates its state, looks up the four LPS ranges and
                 pre-normalises them
Range            Selects the candidate by ``codIRange[7:6]``, one 9-bit subtract, picks
                 the MPS or the pre-normalised LPS result, gives the shift and the addend
                 for ``codILow``
Low              Adds to ``codILow`` and turns the shifts into up to 7 events
Outstanding      Resolves the events against ``bitsOutstanding`` into a descriptor, counts
                 the bits of the macroblock and the bins of the slice
Packer           Writes the descriptor's bits into bytes
================ ========================================================================

Each stage loads its registers only for a valid step. The loops of the coder, the context
state, ``codIRange``, ``codILow`` and ``bitsOutstanding``, each close within one stage. A
context used by two consecutive bins needs no forwarding, because the context stage reads and
writes the state in the same cycle.

At a slice start the contexts are written 8 at a time, one row of the table per cycle, with
one register stage after the table and one after the multiply and clip. The sequencer holds
the next step until the last row is written, so a slice start costs about 60 cycles.

Low update
~~~~~~~~~~

Because ``codILow + codIRange`` never exceeds 1024 in the standard's own registers, a carry
never leaves the 10-bit ``codILow``. ``RenormE`` then reduces to a simple rule. Let ``c`` be
bit 9 of ``codILow`` after the addition and ``x`` the next lower bit at each shift. A shift with
``c`` set puts a 1, a shift with ``c`` and ``x`` clear puts a 0, and a shift with ``c`` clear and
``x`` set adds one outstanding bit. After each shift ``c`` becomes ``c AND x``. For ``s`` shifts
the new ``c`` is the AND of bits 9 down to ``9 - s``, so all events of a step come from prefix
ANDs, and the new ``codILow`` is that bit above ``(codILow << s)[8:0]``. A bypass bin is one
such event on ``2 * codILow + bin * codIRange``. A terminating bin of 1 takes 7 shifts, and the
flush step adds three puts.

The outstanding stage finds the first and the last put of the step. The first put writes its
bit, unless ``firstBitFlag`` is still set, and then the complement once for every outstanding
bit, including the events of the step before it. Later puts of the step write their own bit
and the complement for the events between them. The descriptor is therefore a lead bit, a
run of its complement of length ``bitsOutstanding`` plus the events before the first put, and
a tail of at most 6 bits. Events after the last put become the new ``bitsOutstanding``.

The number of bits of a macroblock is the number of events of its steps, less one for the put
that clears ``firstBitFlag``. It is reported with ``o_bits_valid`` once the macroblock's last
step leaves the outstanding stage, and saturates at 65,535.

Bit packer
~~~~~~~~~~

The packer takes up to 16 bits of a descriptor per cycle and merges them with the up to 7
bits left from earlier steps, so it emits one or two bytes a cycle. A descriptor whose bits
fit in 16 is taken in one cycle. A longer run is taken 16 bits at a time and the tail follows
in the last cycle, so a carry through a long outstanding run stalls the coder only for the
cycles its bytes need. At the slice end the remaining bits are padded with zeros to a byte,
then ``OUT_SLICE_END`` follows with the slice's bin count. ``data[0]`` is the first byte of an
item in stream order.

FIFOs and counters
~~~~~~~~~~~~~~~~~~

The sequencer issues a step only when the descriptor FIFO has room for it and every step
already in the pipeline, so the stages after the sequencer never stall and no ready signal
crosses them.

====================== ======= ============ ===================================================
Storage                Depth   Width (bits) Reason
====================== ======= ============ ===================================================
Regular group FIFO     8       187          Absorbs bursts of ``alr_se``
Bypass group FIFO      8       12           Absorbs bursts of ``alr_se``
Descriptor FIFO        8       73           Four steps in flight plus room to keep issuing
Output FIFO            2       79           Registered ready towards ``alr_nal``
====================== ======= ============ ===================================================

=========================== ====== =========================================================
Counter                     Width  Reason
=========================== ====== =========================================================
``codIRange``               9      256 to 510
``codILow``                 10     ``codILow + codIRange`` stays within 1024
``bitsOutstanding``         33     Renormalisation events of the longest slice, see below
Run left in the packer      33     Same as ``bitsOutstanding``
Bits of a macroblock        17     16-bit result and a saturation bit
Bins of a slice             32     Saturating, at most about 2.4e9 in an 8K slice
Macroblock address          17     129,600 macroblocks at 7680 x 4320
Context init row            6      58 rows of 8 contexts
=========================== ====== =========================================================

``bitsOutstanding`` never exceeds the number of renormalisation events since the slice start,
because every event adds at most one to it. That count is bounded by the slice. A coefficient
level has at most 16 bits, so a coefficient costs at most 16 regular bins (significance, last
and 14 prefix bins) and 32 bypass bins (31 of the UEG0 suffix and the sign). A regular bin
shifts at most 6 times and a bypass bin once, so the 384 coefficients of a macroblock give at
most 49,152 events. With fewer than 1,000 events for the rest of the macroblock's syntax and
10 for the termination, a macroblock stays below 2^16 events, and a slice of at most 129,600
macroblocks below 2^33 - 8. A counter of 33 bits can therefore never wrap. Stalling the coder
near a smaller limit was not chosen, because outstanding bits can only be resolved by later
bins, which a stall would hold back. The same bound keeps a macroblock's bit count below
65,535, so the saturation of ``o_bits`` is never reached with 16-bit levels.

Abort, idle and busy
~~~~~~~~~~~~~~~~~~~~

``i_flush`` clears every FIFO and every control register in one cycle, so ``o_idle`` follows
in the next cycle. ``o_busy`` is high while an input is valid, a FIFO holds data, a step is in
the pipeline, the contexts are being initialised or a bit count is being reported. Between
slices the packer keeps up to 7 bits, which need no clock.

Assertions
~~~~~~~~~~

The RTL checks that ``codIRange`` stays within 256 to 510, that ``bitsOutstanding`` stays below
2^33 - 8 and below the events of the slice, that ``codILow`` never overflows, that the flush
leaves no outstanding bit, that only a slice start is accepted outside a slice and no bin
follows the terminating bin, that the descriptor FIFO never overruns, and that every input and
output group is held while stalled.

Formal proof
~~~~~~~~~~~~

``dv/formal/cabac/cabac_arith.sby`` proves the range and outstanding properties on
``alr_cabac_arith``. The harness drives every step kind in any order and any state, with the
LPS candidates from the real ``alr_cabac_lps``, and flush and reset at any time. The proof
form uses immediate assertions over the registers, read with ``FORMAL`` and ``SYNTHESIS``
defined. The case tables are mapped to logic before the proof, because an unmapped read-only
memory is left unconstrained by induction.

=============================================== ============================== ==============
Property                                        Task and engine                Result
=============================================== ============================== ==============
``codIRange`` in 256..510 after every step      ``induction``, smtbmc yices,   proved
                                                k-induction depth 6
``bitsOutstanding`` at most the events of the   ``induction``                  proved
slice and below 2^33 - 8
Both, from reset                                ``bmc``, smtbmc yices,         no failure
                                                depth 40
=============================================== ============================== ==============

The outstanding proof assumes that a slice has fewer than 2^33 - 8 renormalisation events,
which the bound above gives. ``abc pdr`` was also tried and had not converged after seven
minutes on the 33-bit counters, so it is not part of the script. ``make formal`` runs both
tasks.

Bitstream writer
----------------

``alr_nal`` starts every slice with its header, preceded by the SPS and PPS when the slice is
the first of its frame, sends the coder's bytes after the ``cabac_alignment_one_bit`` run, and
closes the frame after its last slice. All bytes pass through one emulation prevention stage
into a beat assembler and the AXI write manager.

===================== ========================================================================
Module                Contents
===================== ========================================================================
``alr_nal``           Slice sequencing, ``cabac_zero_word`` padding, FIFOs, idle and busy
``alr_nal_hdr``       Start codes, NAL headers, SPS, PPS and slice header, bit writer
``alr_nal_epb``       Emulation prevention, two bytes in and up to three out per cycle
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
chunk is pushed after its last beat. ``o_bready`` is high whenever the reset is not held, and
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
``status``          ``FRAME_COMPLETE``
=================== ============================================================

A response of SLVERR or DECERR pulses ``o_write_error`` once, and no report follows it until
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

With ``i_flush`` high the writer accepts no items, issues no new burst and drops the chunks
and frames it holds. A burst whose address is already valid completes its handshake, the
data of every issued burst is sent and every response is awaited. The beat FIFO is emptied
once no issued burst has beats left in it. When nothing is outstanding the fill and issue
positions are reloaded from ``o_ring_wrptr`` and the committed count, and ``o_idle`` is high, so
the next frame continues at the write pointer, in the partly written beat if there is one. A
reset clears every register and restarts the ring at offset 0. ``i_ring_restart`` does the same
for the offsets and counts, and an assertion checks that no burst is in flight when it comes.

Clock gating
~~~~~~~~~~~~

``alr_nal``'s ``o_busy`` is high only in cycles in which a register of the writer changes: an
item taken from the coder, a header step, a byte group passed through the escaper or into a
beat, a padding step, a burst issued, an address, data beat or response handshake, a frame
report, an error pulse, ``i_ring_restart`` and the resynchronisation after an abort. The clock
stays stopped while a slice waits for coder bytes, while bytes wait behind a full FIFO or a
stalled AXI channel, and while a chunk waits for ring space. The free space is recomputed from
``i_ring_rdptr`` two cycles behind it, so a chunk that waits for space wakes the writer whenever
the read pointer differs from the one last sampled, and for the following cycle in which the
free count catches up.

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

``gap_r`` and ``free_r`` load in every cycle in which a chunk is offered, because the host may
move its read pointer in any cycle.

Verification
------------

The coder's testbench ``dv/unit/cabac`` reads a bin trace and the expected bytes written by
``cabac_ref.c``, an independent C coder written step by step from clause 9.3.4 with its own
copy of the tables. Its (m, n) table was typed from a different source than the generator's,
and the two agree on all 460 pairs and on both state tables. The trace holds slices with QP 0,
51 and random values, random contexts with a few strongly skewed ones so that long MPS runs
occur, bypass runs of 0 to 40, a carry through 150 outstanding bits, which gives a run of zero
bytes, and a run of 90 outstanding bits resolved to ones. One slice is cut by a flush and one
by a reset. The testbench sends groups of random size with random gaps, stalls the output,
checks every byte, slice start, slice end, bin count and bit count, and offers the next group
in the first cycle after each abort.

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
it is valid. The host's read pointer reaches both writers after random holds of up to 40
cycles, so a chunk that waits for ring space often sees a single move of it.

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
Write error          SLVERR on two bursts, one error pulse, no report, abort
Reset                Reset with bursts in flight, an item in the first cycle after it
==================== ===========================================================================

================================= ========= ===================================================
Run                               Result    Notes
================================= ========= ===================================================
``cabac.stall`` (30% stalls)      pass      12 slices, 19,000 bins
``cabac.stream`` (no stalls)      pass      16 slices, one step per cycle while issuing
``cabac.slow`` (75% stalls)       pass      10 slices
``nal.stall`` (20% stalls)        pass      ffmpeg header check passes
``nal.bursty`` (60% stalls)       pass      ffmpeg header check passes
``cabac_arith.sby induction``     proved    depth 6, about 4 s
``cabac_arith.sby bmc``           pass      depth 40, under a minute
================================= ========= ===================================================

Lint (Verilator ``-Wall`` and slang) and the elaboration checks are clean for both units. The
one-bin coder has not been synthesized, so its timing at 533 MHz is not yet measured.
