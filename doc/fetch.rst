Frame fetch
===========

``alr_fetch`` reads the NV12 source of each frame over the AXI4 read manager into the row
buffer, one macroblock row at a time, pads the right and bottom edges, and hands each complete
row to ``alr_cd`` as a row token. It serves the row buffer to ``alr_cd``, ``alr_fd`` and
``alr_chroma`` through three read ports, and takes a row slot back once all three have
released it. The unit runs on its own gated clock, enabled by ``o_busy``.

============================ ======== ======== ===============================================
Parameter                    Default  Range    Meaning
============================ ======== ======== ===============================================
``MAX_WIDTH``                7680     1920 to  Widest frame in pixels. The row buffer holds
                                      7680     ``2 * 24 * MAX_WIDTH`` bytes.
``READ_OUTSTANDING``         8        2 to 8   Bursts in flight on the read manager
============================ ======== ======== ===============================================

The unit is built from three blocks.

======================== ==================================================================
Module                   Contents
======================== ==================================================================
``alr_fetch_ctl``        Frame sequencing, slot layout, slot ring, row tokens and releases
``alr_fetch_axi``        Burst generation, the queue of bursts in flight, the beat queue and
                         read errors
``alr_fetch_rowbuf``     Row buffer banks, bank arbitration, right-edge padding and the read
                         pipelines
======================== ==================================================================

Row buffer
----------

A macroblock row is 24 lines, 16 of luma and 8 of chroma. Each line is stored as one 128-bit
word per macroblock column. A luma word holds 16 pixels with the leftmost in bits 7:0. A chroma
word holds 8 Cb,Cr pairs with Cb in the even bytes. Inside the unit the lines of a row are
numbered 0 to 23, chroma line ``k`` being line ``16 + k``.

Each line has ``P = 2 * MAX_WIDTH / 16`` word positions (960 at 7680). A row slot takes
``width_mbs`` consecutive positions in each of the 24 lines, and slot ``s`` starts at position
``s * width_mbs``. The number of slots is the smaller of 16 and ``P / width_mbs`` rounded
down. It is found when a frame with a new width starts, by adding ``width_mbs`` to a running
total once per cycle for at most 16 cycles, so no divider is needed.

============== ================ ================
Frame width    Slots at         Slots at
               MAX_WIDTH 7680   MAX_WIDTH 1920
============== ================ ================
up to 240      16               16
480            16               8
960            16               4
1920           8                2
3840           4
7680           2
============== ================ ================

The buffer is split into four banks of ``alr_ram_sp``, each one word (128 bits) wide. Word
position ``p`` of line ``l`` is placed in bank ``(l + p) mod 4`` at address
``l * P / 4 + p / 4``. Consecutive columns of a line, which the writer fills, and consecutive
lines of a column, which the clients read, both rotate through the four banks.

============== ============ ============ =====================================================
MAX_WIDTH      Bank depth   Banks        256 x 128 fakeram per bank, tiled by depth
============== ============ ============ =====================================================
7680           5760 words   4            23 (22.5 used)
1920           1440 words   4            6 (5.6 used)
============== ============ ============ =====================================================

At 64 cycles per macroblock the writer makes 24 accesses per macroblock, ``alr_cd`` 16,
``alr_fd`` 16 and ``alr_chroma`` 8. Spread over four banks this is 6 writes and 10 reads per
bank, so each bank is busy in 16 of 64 cycles (25%).

Arbitration
~~~~~~~~~~~

Each bank has a round-robin arbiter over four requesters: the writer and the three clients. A
requester asks for exactly one bank, found from the low two bits of its line and position, and
its ready is the grant. The pointer moves past the winner, so a requester waits at most three
cycles for its bank.

====== ============ ==============================================================
Cycle  Stage        Work
====== ============ ==============================================================
n      Request      Bank from the address, arbitration, ready. The slot position
                    is added to the column.
n+1    Address      Bank address, right-edge padding of a write
n+2    RAM          One access per bank
n+3    Read data    Bank output selected for each client
n+4    Output       ``o_*_rb_data_valid`` and ``o_*_rb_data``
====== ============ ==============================================================

Read data is valid exactly 4 cycles after the cycle in which the request is accepted, in
request order, and the client must take it. ``alr_cd`` and ``alr_fd`` read luma lines 0 to 15,
``alr_chroma`` reads chroma lines 0 to 7, and the column must be below the frame's
``width_mbs``.

A client may read a slot only between the handshake of its token and the client's release of
it. Assertions in ``alr_fetch`` check the slot, the line and the column of each request. A
client may release a row in the cycle after its last request, before the data has returned.
This is safe because a freed slot is next written at least 8 cycles later, after a new burst
has been issued and answered.

Slot ring and row tokens
------------------------

Slots are used in ring order. A slot is free when it is not being filled, its token is not
waiting, and no client holds it. Before the first burst of a row, the next slot of the ring
must be free, and it is then marked as being filled. Rows complete in the order they were
issued because the read data returns in order. When the last beat of a row has been written,
its token is offered to ``alr_cd`` (``o_row_valid``, ``o_row_token`` with job, ``frame_seq``,
``mb_y``, ``row_slot`` and ``last_row``). Tokens are offered in row order.

The token handshake marks the slot held by all three clients. Each client releases its rows in
order with one ``i_*_row_release`` pulse per row, and each pulse clears the client's hold on
its oldest held slot. The slot is free again when all three holds are clear.

A new frame is taken from the queue (``o_start_ready``) as soon as the last line of the
previous frame has been passed to the burst engine, so the first rows of the next frame are
fetched while the previous frame is still being read.

Width change
~~~~~~~~~~~~

A frame whose ``width_mbs`` equals that of the current layout continues the ring. A frame with
a different ``width_mbs`` waits until all slots are free, which means that all rows of the earlier
frames have been released by the three clients. Only then is the layout recomputed and the ring
restarted at slot 0. Without this wait the new layout would overwrite rows still being read.

Padding
-------

Each line is read as ``width_mbs = ceil(width / 16)`` words, and each of these words holds at
least one pixel, so no byte beyond the last word of a line is read. In the last word of each
line, the bytes from ``width mod 16`` on (when it is not 0) are replaced before the word is
written. Luma repeats its last pixel and chroma its last Cb,Cr pair.

Lines at or below ``height`` (luma) or ``height / 2`` (chroma) repeat the last line of the plane.
They are fetched again from the address of that last line, because the line address stops
advancing there. No line beyond the frame is read. The cost is one extra line read for each
padded line, which only occurs in the last macroblock row.

Burst generation
----------------

``alr_fetch_ctl`` walks the 24 lines of each row and passes one line request per line to
``alr_fetch_axi``: the line address, ``width_mbs`` words, the slot, the line and the start
position. Line addresses advance by the plane's stride. The burst engine splits a line into
bursts of ``min(16, words left, words to the next 4 KB boundary)`` beats and issues at most one
burst per cycle. A line is taken in the cycle its predecessor issues its last burst.

====================== =================== ================================================
Signal                 Value               Note
====================== =================== ================================================
``o_arid``             0                   Data returns in order
``o_arsize``           3'b100              16-byte beats
``o_arburst``          2'b01               INCR
``o_arlen``            0 to 15             Never crosses 4 KB or the line's last word
``o_arcache``          4'b0011             Normal, non-cacheable, bufferable
``o_arprot``           3'b000              Unprivileged, secure, data
====================== =================== ================================================

Each burst is entered in a queue when it is issued and leaves it with its RLAST beat, so the
queue length is the number of bursts in flight. A burst is issued only while fewer than
``READ_OUTSTANDING`` are in flight, or in the cycle in which the oldest one completes. Beats go
through a 4-entry beat queue to the row buffer writer. ``o_rready`` is low only when that queue
is full, which lasts at most a few cycles because the writer wins its bank within four cycles.

Throughput
~~~~~~~~~~

The fetch must supply 24 beats per macroblock, which at 64 cycles per macroblock is 24 beats
per 64 cycles. With ``L`` cycles of read latency and bursts of ``B`` beats, the read port
carries at most ``READ_OUTSTANDING * B`` beats per ``L + B`` cycles. Below 256 pixels of width
a line is shorter than 16 words, so all of its bursts are short. At 300 cycles of latency and
``READ_OUTSTANDING`` 8 the bound falls below 24 beats per 64 cycles for lines of 14 words
(224 pixels) or fewer. Such frames are bound by the read port and not by the unit.

The figures below are measured by the unit test with a fixed latency of 300 cycles, no stalls
and fast clients, in beats per 64 cycles from the first to the last beat of the frame. The
unit test requires at least 24 for the widest frame of each build at ``READ_OUTSTANDING`` 8.

=========================== ==================== ====================
Frame                       READ_OUTSTANDING 8   READ_OUTSTANDING 2
=========================== ==================== ====================
7680 x 48                   25.9                 6.5
1920 x 48 (MAX_WIDTH 1920)  24.4                 not run
240 x 256                   24.6                 6.1
64 x 256                    6.8                  1.7
=========================== ==================== ====================

Errors, abort and reset
-----------------------

``o_read_error`` is high in every cycle in which a beat with RRESP SLVERR or DECERR is taken,
also during a flush and after an earlier error of the frame. It is driven combinationally from
the R channel. After the first such beat no burst is issued (an address already offered stays
valid until accepted), ``o_rready`` stays high and all later beats are dropped, so the row being
filled never completes and no further token of the frame is offered. The unit waits in this
state for ``i_flush``.

While ``i_flush`` is high the unit issues no new burst. An address issued in the cycle before
the flush rises is presented in its first cycle and stays valid until accepted. The unit keeps
``o_rready`` high and drops all beats up to the RLAST of each burst issued. It clears the slot
ring, the layout, the tokens, the beat queue and the read pipelines, and refuses new frames.
``o_idle`` is high only when no burst is in flight, no frame is being issued and no slot is in
use.

While ``i_rst_n`` is low, ``o_arvalid`` and ``o_rready`` are low, no port offers a ready or a
token, and no row buffer bank is accessed. The last rule matters in the first cycle of a reset
after power-up, when the stage valids still hold random values. Responses to bursts issued before a reset are not expected after it, because the
interconnect is reset with the unit.

Clock gating
------------

``o_busy`` is high in cycles in which a register of the unit changes: a frame taken, a line
passed to the burst engine, a burst issued, an address accepted (``o_arvalid`` and
``i_arready``), a read beat taken, a beat written into the row buffer, a row buffer request
granted, a read in the row buffer pipeline, a token taken, a release, a step of the slot layout,
a slot allocated, and ``i_flush``. The clock stays stopped while the unit only waits: for a
frame it cannot yet take, for ARREADY, for read data of bursts in flight, for a free slot, and
for a client to take a token or release a row. A handshake that ends such a wait enters
``o_busy`` combinationally in the same cycle, so the edge that completes it reaches the unit.
A waiting address, token or beat stays in its register while the clock is stopped.

Three terms ask for the clock when a change is possible rather than certain, so that no long
path runs from an input to ``o_busy``: a line offered to an idle burst engine, an active line
with a free burst slot, and a beat in the write queue. The first two stay high after a read
error until the abort, and the third while the row buffer arbiter serves other requests.

Every datapath register loads only with the valid or handshake of its operand. The registers
below load in every clocked cycle. They are control bits, none of them holds data.

================================================ ===================== ======================
Register                                         Module                Reason
================================================ ===================== ======================
``s1_valid_r``, ``s2_valid_r``, ``s3_valid_r``,  ``alr_fetch_rowbuf``  Valid bits of the
``out_valid_r``                                                        address, RAM and read
                                                                       data stages
================================================ ===================== ======================

The read data register of each row buffer bank inside ``alr_ram_sp`` loads only on a read of
that bank, and ``out_data_r`` only with the valid of the read data stage.

Verification
------------

The unit test ``dv/unit/fetch`` drives ``alr_fetch`` on a gated clock from ``o_busy``, with the
behavioural AXI memory ``alr_axi_rd_mem`` and three client models. A second instance runs on
the free clock with the same inputs, and every cycle outside reset and flush the testbench
checks that both drive the same valids, readies, idle and busy flags, and the same address,
token or read data while it is valid. The test writes generated
pixels into the memory and computes each expected word itself, including the padding. Each
client reads all words of each row it receives, and each word and its latency are checked.
The memory model flags any beat that reads a word holding no frame data and checks the burst
rules. In every cycle outside reset ``o_read_error`` must equal a beat with RRESP bit 1 being
taken, and the row and flush error cases must each take at least two error beats during the
flush.

======== ============================================================================
Build    Scenarios
======== ============================================================================
ro8      MAX_WIDTH 7680, READ_OUTSTANDING 8: strides above the width, widths 1928,
         24, 16 and 32, lines that cross 4 KB inside a burst, a width change with
         slow readers of the last wide row, one slow client at a time across a ring
         wrap, a full beat queue, a read error, read errors on every luma line of a
         macroblock row and on every beat returned during a flush, an abort with 8
         bursts in flight, a reset in mid-traffic with a frame taken in the first
         cycle after it, and the throughput figures
ro4      READ_OUTSTANDING 4: the mixed frames, the read errors of a row and of a
         flush, and the abort
ro2      READ_OUTSTANDING 2: the mixed frames, a read error, the read errors of a
         row and of a flush, a reset and the throughput figures
w1920    MAX_WIDTH 1920: 16 slots, widths 16, 24, 56 and 1912, 1920 x 1080 and
         64 x 1080 (bottom padding to 1088), a width change, slow clients, a full
         beat queue, an abort, a reset and the throughput figures
======== ============================================================================

Each build starts from random register contents and uses random ARREADY and RVALID stalls,
latencies up to 300 cycles, random client request gaps and random release delays on fixed
seeds. A watchdog fails the test after 6 million cycles or after 40,000 cycles without
progress. At the end the gated clock must stay stopped for 2,000 cycles.

The burst engine is proved with SymbiYosys in ``dv/formal/fetch``. ``fetch_axi.sby`` and
``fetch_axi_ro8.sby`` prove all properties by k-induction of depth 6 with the ``smtbmc yices``
engine, so the properties hold in all reachable states and not only up to a depth.
``fetch_axi_cover.sby`` reaches each cover point within 30 cycles with the same engine:
``READ_OUTSTANDING`` bursts in flight, a line split at a 4 KB boundary, a full beat queue with
RREADY low, a read error, a read error after an earlier one, a read error during a flush and
the end of a flush. The three files run with ``sby -f`` in that folder.

``fetch_axi.sby`` takes ``READ_OUTSTANDING`` 2 and ``fetch_axi_ro8.sby`` the default of 8, both
with a 2-entry beat queue and lines of 1 to 40 words at any word address below 256 MB. The
harness contains a subordinate that accepts an address within 3 cycles and returns the data in
order with RVALID within 3 cycles. Each beat carries, as its data, the slot, line and position
of the word it was read for, taken from the harness's own walk of the line requests. The row
buffer writer takes a beat within 3 cycles, and a flush lasts until the unit reports idle, as
the register block runs it. The proved properties are:

* the bursts in the engine's queue equal the bursts accepted and not yet completed plus the one
  offered, and never exceed ``READ_OUTSTANDING``
* when idle, no burst is in flight or offered, and all words of all lines have been requested
* each burst has ARLEN of at most 15, is word aligned, does not cross 4 KB and holds its
  address and length until ARREADY
* the bursts of each line start at its address and follow each other with no gap, no overlap
  and no word beyond the line, and lines are requested in order
* each beat written to the row buffer carries the slot, line and position it was read for, a
  beat is written only after it was read, and when idle all beats read without error have
  been written
* ``o_read_error`` is high exactly in the cycles in which a beat with an error response is
  taken, and ``o_rready`` is high during a flush
* with a burst in flight, a beat is accepted at least once every 9 cycles
* ``o_arvalid`` and ``o_rready`` are low in reset

The harness also states the engine's internal invariants (line registers against the walk of
the line requests, queue entries against the bursts in flight, beat queue contents) so that the
induction closes. The properties that concern the engine alone are also written as concurrent
assertions in ``alr_fetch_axi`` and ``alr_fetch`` and run in the unit tests: bursts queued
against bursts owed at the ports, the burst rules, each beat within its burst, no error beat
written to the row buffer, RREADY during a flush and in reset, and RREADY low for at most 8
cycles in a row. In simulation
the coverage of each line and the word each beat lands in are checked end to end by the memory
model and the data checks.
