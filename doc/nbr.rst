Top lines
=========

``alr_nbr`` holds the reconstructed line above the current macroblock row for every macroblock
column, in two single-port RAMs. The luma RAM keeps the bottom luma line of the last committed
macroblock of each column together with its 8x8 syntax, and the chroma RAM keeps its bottom
chroma line. Each RAM has its own commit scoreboard and its own arbiter. ``alr_cd`` and
``alr_fd`` read the luma RAM, ``alr_chroma`` reads the chroma RAM, ``alr_rec`` commits luma and
``alr_chroma`` commits chroma. The unit runs on its own gated clock, enabled by ``o_busy``.

============ ======= ============== =========================================================
Parameter    Default Supported      Meaning
============ ======= ============== =========================================================
MAX_WIDTH    7680    1920 to 7680   Widest frame in pixels, a multiple of 16. The RAMs hold
                                    ``MAX_WIDTH / 16`` words.
============ ======= ============== =========================================================

The two sides are instances of ``alr_nbr_side``, which contains the RAM, the scoreboard, the
arbiter and the read pipeline of one line.

Storage
-------

Word ``c`` of a RAM belongs to macroblock column ``c``. A luma word is the bottom line (y = 15)
with the leftmost pixel in bits 7:0, and the ``nbr_syntax_t`` of the same macroblock in bits
136:128. A chroma word is the bottom chroma line (y = 7) as 8 Cb,Cr pairs with Cb in the lower
byte of each pair. RAM contents are not initialized, and nothing is read before it has been
committed in the current frame.

====== ============ ===================== =====================
RAM    Word width   Words at MAX_WIDTH    Words at MAX_WIDTH
                    7680                  1920
====== ============ ===================== =====================
Luma   137 bits     480 (65,760 bits)     120 (16,440 bits)
Chroma 128 bits     480 (61,440 bits)     120 (15,360 bits)
====== ============ ===================== =====================

Ports
-----

============================ ==== =========================================================
Port                         Dir  Description
============================ ==== =========================================================
``i_cd_valid``, ``i_cd_req`` in   Luma read for ``alr_cd`` (``nbr_rd_req_t``)
``o_cd_ready``               out  The read is accepted in this cycle
``o_cd_data_valid``          out  Read data of ``alr_cd``, two cycles after acceptance
``o_cd_data``                out  Luma word
``i_fd_valid``, ``i_fd_req`` in   Luma read for ``alr_fd``
``o_fd_ready``               out  The read is accepted in this cycle
``o_fd_data_valid``          out  Read data of ``alr_fd``, two cycles after acceptance
``o_fd_data``,               out  Luma word and its ``nbr_syntax_t``
``o_fd_syntax``
``i_luma_wr_valid``          in   Luma commit from ``alr_rec``
``i_luma_wr_req``            in   ``nbr_wr_req_t`` of the commit
``i_luma_wr_data``,          in   Bottom luma line and syntax of the macroblock
``i_luma_wr_syntax``
``o_luma_wr_ready``          out  The commit is written in this cycle
``i_chroma_valid``,          in   Chroma read for ``alr_chroma``
``i_chroma_req``
``o_chroma_ready``           out  The read is accepted in this cycle
``o_chroma_data_valid``      out  Read data, two cycles after acceptance
``o_chroma_data``            out  Chroma word
``i_chroma_wr_valid``,       in   Chroma commit from ``alr_chroma``
``i_chroma_wr_req``,
``i_chroma_wr_data``
``o_chroma_wr_ready``        out  The commit is written in this cycle
``i_jobs``                   in   Not used by this unit
============================ ==== =========================================================

``o_cd_data`` and ``o_fd_data`` are the same register, and so are the data of the two luma
readers. Only the matching ``*_data_valid`` marks whose read it holds.

Commit scoreboard
-----------------

Each side keeps the ``seq`` of the frame it is committing and the number of that frame's
macroblocks already committed. Both are 0 after reset and after a flush. A commit is written
to column ``col`` and then adds one to the count. A commit with ``last_in_frame`` set instead
moves the side to ``seq + 1`` (modulo 4) with a count of 0.

A read of ``need_seq``, ``need_addr`` and ``col`` is eligible once the side's ``seq`` equals
``need_seq`` and its count is above ``need_addr``. Until then its ready stays low and the
client holds the request. Commits are never held behind a waiting read, so the commit that a
read is waiting for always gets through.

The rule relies on three properties of the clients:

- each side commits every macroblock of a frame exactly once and in address order;
- a client never reads for a macroblock that has already committed on the side it reads, so
  the frame of ``need_seq`` is never older than the side's frame;
- a reader is at most three frames ahead of the writer of its side, which the four-entry job
  queue guarantees.

``need_addr`` is the address of the macroblock in column ``col`` whose bottom line is wanted.

Arbitration and timing
----------------------

Each RAM has a round-robin arbiter over its eligible readers and its writer (three requesters
on the luma side, two on the chroma side). The ready of a requester is its grant, and the
arbiter's pointer moves past the winner, so an eligible request waits at most two cycles on the
luma side and one cycle on the chroma side. A commit waits no longer than that.

====== ========== ===========================================================================
Cycle  Stage      Work
====== ========== ===========================================================================
n      Request    Eligibility against the scoreboard, arbitration, ready. The granted request
                  drives the RAM, and a granted commit updates the scoreboard at the end of the
                  cycle.
n+1    RAM        Read data leaves the RAM
n+2    Output     ``o_*_data_valid`` and the data register
====== ========== ===========================================================================

Read data is valid exactly 2 cycles after the cycle in which the read is accepted, in request
order, and the client must take it. A read accepted in the cycle after a commit to the same
column sees the committed word. A read and a commit of one side are never accepted in the same
cycle.

Abort and reset
---------------

While ``i_rst_n`` is low or ``i_flush`` is high every ready is low. A flush clears both
scoreboards and the arbiters and drops reads in flight, so no read data leaves the unit after
the cycle in which the flush is first seen. ``o_idle`` is high when no read is in flight.
``o_busy`` is high when a request is granted or a read is in flight. A read that waits for
its commit does not raise it, because only the commit can let the read proceed, and the commit
is granted and raises ``o_busy`` in its own cycle. The scoreboard then advances, and the read
is granted in the next cycle if it is the oldest eligible one.

Every datapath register loads only with a valid. The registers below load in every clocked
cycle.

=============================== =====================================================================
Register                        Reason
=============================== =====================================================================
``issued_r``, ``data_valid_r``  Valid bits of the RAM and output stages
``last_r``                      Arbiter pointer. It takes its next value, which equals the current
                                one in a cycle without a grant
=============================== =====================================================================

``data_r`` loads only while ``issued_r`` is set, and the RAM's own read register only on a read.

Assertions
----------

========================== =====================================================================
Assertion                  Checks
========================== =====================================================================
``a_commit_order``         A commit carries the side's ``seq`` and its address equals the count
``a_rd_not_overwritten``   At acceptance, the column still holds ``need_addr`` of ``need_seq``,
                           so no column is read after the macroblock below it has committed
``a_rd_fair``              An eligible read waits at most one round of the arbiter
``a_writer_served``        A commit that is not accepted lost to a read in the same cycle
``a_one_access``           At most one grant per RAM and cycle
``a_rd_stable``,           A waiting request and its data stay unchanged
``a_wr_stable``
``a_rd_column``,           Columns are below ``MAX_WIDTH / 16``
``a_wr_column``
``a_width_range``          ``MAX_WIDTH`` is a multiple of 16 from 1920 to 7680
``a_idle_quiet``           No read data while idle
========================== =====================================================================

``a_rd_not_overwritten`` compares against the address of the last commit to each column, which
the assertion block records for itself.

Verification
------------

``dv/unit/nbr`` drives all five ports at once with random gaps. Each side commits a sequence of
frames (1 to 6 columns wide and 1 to 5 rows high, with one frame of ``MAX_WIDTH / 16`` columns
in every other epoch), and each reader reads the top-left, top and top-right words of its
current macroblock in random order. A commit of macroblock ``j`` waits until every reader of
that side has read the words that ``j`` overwrites. A reader runs ahead of the commits as far
as three frames, so many reads wait in the unit for the commit that they need. The testbench
keeps its own copy of both lines and checks every returned word, its syntax, the two-cycle
latency, and that no read was accepted before its commit. Of eight epochs, three end with a
flush and two with a reset in the middle of traffic, and the unit starts from random register
and RAM contents.

=========== ======= ======= ========================= =================
Variant     Reads   Commits Reads that waited for a   Full-width reads
                            commit
=========== ======= ======= ========================= =================
``w1920``   4858    2396    318                       2576
``w7680``   11017   5069    343                       8662
=========== ======= ======= ========================= =================
