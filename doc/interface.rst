Interface
=========

Alruba-AVC encodes NV12 frames held in memory into an H.264 High-profile intra-only Annex B
byte stream. The host programs it through an APB4 register port and queues frames as jobs in a
four-entry queue. An AXI4 read manager fetches the source frames, and an AXI4 write manager
writes the bitstream into a ring buffer whose read pointer the host maintains. Every frame
leaves a report with its position in the ring, its size and its status, and one level
interrupt signals reports, errors and the end of an abort.

The block has one clock (``i_clk``) and one synchronous active-low reset (``i_rst_n``). The
APB port, both AXI managers and the core run on that clock and that reset, so the block is a
single clock and reset domain with no clock-domain crossing, and a reset always covers the
whole block.

Parameters
----------

================= ======= ============== ====================================================
Parameter         Default Supported      Meaning
================= ======= ============== ====================================================
MAX_WIDTH         7680    1920 to 7680   Widest frame in pixels that a push accepts. It sizes
                                         the row buffer and the top line. It must be a
                                         multiple of 16.
READ_OUTSTANDING  8       2 to 8         Read bursts that can be in flight at once.
================= ======= ============== ====================================================

Ports
-----

=================== ===== ====== ===========================================================
Port                Dir   Width  Description
=================== ===== ====== ===========================================================
``i_clk``           in    1      Clock of the whole block
``i_rst_n``         in    1      Synchronous reset, active low
``i_psel``          in    1      APB select
``i_penable``       in    1      APB enable
``i_pwrite``        in    1      APB write
``i_paddr``         in    12     APB byte address
``i_pwdata``        in    32     APB write data
``i_pstrb``         in    4      APB write strobes
``i_pprot``         in    3      APB protection, ignored
``o_prdata``        out   32     APB read data, zero outside a completing read
``o_pready``        out   1      APB ready, low outside an access phase
``o_pslverr``       out   1      APB error, low while ``o_pready`` is low
``o_irq``           out   1      Level interrupt, active high, see `Interrupt`_
``o_arvalid``       out   1      AXI read address valid
``i_arready``       in    1      AXI read address ready
``o_arid``          out   4      Always 0
``o_araddr``        out   32     Read address, a multiple of 16
``o_arlen``         out   8      Beats minus one, at most 15
``o_arsize``        out   3      Always 4 (16 bytes)
``o_arburst``       out   2      Always INCR
``o_arcache``       out   4      Always 4'b0011
``o_arprot``        out   3      Always 3'b000
``i_rvalid``        in    1      AXI read data valid
``o_rready``        out   1      AXI read data ready
``i_rid``           in    4      Must be 0, the ID of every read burst
``i_rdata``         in    128    Read data
``i_rresp``         in    2      Read response, see `AXI read manager`_
``i_rlast``         in    1      Last beat of a read burst
``o_awvalid``       out   1      AXI write address valid
``i_awready``       in    1      AXI write address ready
``o_awid``          out   4      Always 0
``o_awaddr``        out   32     Write address, a multiple of 8
``o_awlen``         out   8      Beats minus one, at most 15
``o_awsize``        out   3      Always 3 (8 bytes)
``o_awburst``       out   2      Always INCR
``o_awcache``       out   4      Always 4'b0011
``o_awprot``        out   3      Always 3'b000
``o_wvalid``        out   1      AXI write data valid
``i_wready``        in    1      AXI write data ready
``o_wdata``         out   64     Write data
``o_wstrb``         out   8      Write strobes
``o_wlast``         out   1      Last beat of a write burst
``i_bvalid``        in    1      AXI write response valid
``o_bready``        out   1      AXI write response ready
``i_bid``           in    4      Must be 0, the ID of every write burst
``i_bresp``         in    2      Write response, see `AXI write manager`_
=================== ===== ====== ===========================================================

The AXI managers have no AxLOCK, AxQOS, AxREGION or user signals. Every access is a normal
access, and an interconnect that has these signals should drive 0 on them. Address, length and
data outputs have no meaning while their VALID is low.

Register port
-------------

The register port is an APB4 completer with 32-bit data and a 12-bit byte address. Every
transfer has a setup phase and at least one access phase. ``o_pready`` is high in the first
access cycle of every transfer except a write to JOB_PUSH, which has exactly seven wait states
while the job is checked, its macroblock and slice counts are computed and its byte cap is
compared with the floor. The seven wait states apply to every write to JOB_PUSH, whether it is
accepted or refused, including one with a partial strobe. An access phase that a reset left on
the bus has one wait state (see `Reset`_). The port therefore completes one transfer every two
cycles, and a push takes nine. It takes one transfer at a time, so two
register accesses never meet.

A read returns the register contents of the cycle in which ``o_pready`` is high. A write takes
effect at the clock edge that ends that cycle, so a read that follows a write returns the new
value.

The hardware also changes registers at clock edges, and every change that one event makes is
made at one edge:

* a read or write error response sets its ERROR bit and IRQ_STATUS.ERROR, and outside an abort
  sets STATUS.ABORTING, at the same edge,
* a frame report sets IRQ_STATUS.FRAME_DONE and moves STATUS.ACTIVE and STATUS.REPORTS at one
  edge, and from that edge REPORT_INFO, REPORT_OFFSET and REPORT_BYTES show the report if its
  job is the oldest allocated one,
* the end of an abort clears STATUS.ABORTING, writes the reports of the abort and sets
  IRQ_STATUS.ABORT_DONE (and FRAME_DONE) at one edge,
* RING_WRPTR covers every byte of a frame no later than the edge at which its report arrives,
  so a host that sees the report can read the whole frame.

A transfer whose access phase ends at such an edge meets the change, with the outcome given in
`Requests that meet`_. The number of cycles from a response on the bus to the edge is not
specified.

A transfer is refused with ``o_pslverr`` in these cases:

* the address is not one of the registers below (this includes any address whose two low bits
  are not zero),
* a write to a read-only register,
* a write with ``i_pstrb`` other than 4'hf,
* a refused push or pop (see `Jobs`_ and `Frame reports`_),
* a write to RING_BASE or RING_SIZE while a job is allocated or an abort is in progress, or
  with a value that the register does not accept,
* a write to RING_RDPTR with a value not below RING_SIZE,
* an access phase whose setup phase came before a reset or in a cycle with ``i_rst_n`` low (see
  `Reset`_).

A refused write changes nothing, apart from the ERROR bits that a refused push or pop sets. A
write with a partial strobe is refused whatever the register, without setting any ERROR bit,
and a partial strobe on CTRL, JOB_PUSH or REPORT_POP starts no abort, push or pop. A refused
read returns zero. Reads ignore ``i_pstrb``, and ``i_pprot`` is ignored everywhere.
Write-only registers read as zero without an error.

No read has a side effect. Reading IRQ_STATUS, ERROR or the report registers clears and
releases nothing, and reading CTRL, JOB_PUSH or REPORT_POP starts nothing.

Register map
------------

The access types are RO (read-only), RW (read and write), W1C (write 1 to clear) and WO
(write-only, reads as zero). Bits not listed in a register read as zero and ignore writes.

====== ============== ====== ============ ====================================================
Offset Name           Access Reset        Description
====== ============== ====== ============ ====================================================
0x000  ID             RO     0x414C5201   Block identifier
0x004  CTRL           WO     0x00000000   Abort request
0x008  STATUS         RO     0x00000000   Queue, abort and activity state
0x00C  CLK_FORCE      RW     0x00000000   Clock gate overrides, one bit per unit
0x010  IRQ_STATUS     W1C    0x00000000   Interrupt causes
0x014  IRQ_ENABLE     RW     0x00000000   Interrupt enables
0x018  ERROR          W1C    0x00000000   Error record
0x01C  LEVEL_IDC      RW     0x0000003E   ``level_idc`` written into every SPS
0x020  RING_BASE      RW     0x00000000   Ring base address
0x024  RING_SIZE      RW     0x00001000   Ring size in bytes
0x028  RING_RDPTR     RW     0x00000000   Host read offset in the ring
0x02C  RING_WRPTR     RO     0x00000000   Writer offset in the ring
0x040  LUMA_ADDR      RW     0x00000000   Shadow job, luma plane address
0x044  CHROMA_ADDR    RW     0x00000000   Shadow job, chroma plane address
0x048  LUMA_STRIDE    RW     0x00000000   Shadow job, luma line stride in bytes
0x04C  CHROMA_STRIDE  RW     0x00000000   Shadow job, chroma line stride in bytes
0x050  SIZE           RW     0x00000000   Shadow job, width and height in pixels
0x054  SLICE_MBS      RW     0x00000000   Shadow job, macroblocks per slice
0x058  QP             RW     0x0033001A   Shadow job, QP and rate control
0x05C  TARGET_BITS    RW     0x00000000   Shadow job, frame target in bits
0x060  BYTE_CAP       RW     0x00000000   Shadow job, frame size cap in bytes
0x064  OPTIONS        RW     0x00000000   Shadow job, coding options
0x068  JOB_PUSH       WO     0x00000000   Queues the shadow job
0x080  REPORT_INFO    RO     0x00000000   Oldest report, validity, job slot and status
0x084  REPORT_OFFSET  RO     0x00000000   Oldest report, start offset in the ring
0x088  REPORT_BYTES   RO     0x00000000   Oldest report, size in bytes
0x08C  REPORT_POP     WO     0x00000000   Releases the oldest report and its job slot
====== ============== ====== ============ ====================================================

Control registers
~~~~~~~~~~~~~~~~~

**CTRL**

===== =========== ====== ===== ==============================================================
Bits  Field       Access Reset Description
===== =========== ====== ===== ==============================================================
0     ABORT       WO     0     Writing 1 starts an abort. Writing 0 has no effect, and so has
                               a write while an abort is in progress, including one whose
                               access phase ends at the edge that ends the abort.
===== =========== ====== ===== ==============================================================

**STATUS**

===== =========== ====== ===== ==============================================================
Bits  Field       Access Reset Description
===== =========== ====== ===== ==============================================================
2:0   ALLOCATED   RO     0     Job slots allocated, 0 to 4
6:4   ACTIVE      RO     0     Frames started and not yet reported, 0 to 4
10:8  REPORTS     RO     0     Jobs whose report has arrived and not been popped, 0 to 4,
                               including reports not yet shown
12    ABORTING    RO     0     An abort is in progress
13    BUSY        RO     0     A job is allocated without a report, an abort is in progress
                               or a unit was not idle in the previous cycle
===== =========== ====== ===== ==============================================================

**CLK_FORCE**

===== =========== ====== ===== ==============================================================
Bits  Field       Access Reset Description
===== =========== ====== ===== ==============================================================
0     FETCH       RW     0     1 keeps the clock of alr_fetch running
1     CD          RW     0     Same for alr_cd
2     RC          RW     0     Same for alr_rc
3     FD          RW     0     Same for alr_fd
4     REC         RW     0     Same for alr_rec
5     CHROMA      RW     0     Same for alr_chroma
6     NBR         RW     0     Same for alr_nbr
7     SE          RW     0     Same for alr_se
8     CABAC       RW     0     Same for alr_cabac
9     NAL         RW     0     Same for alr_nal
===== =========== ====== ===== ==============================================================

With a bit at 0 the unit clock runs only while the unit has work, during an abort and during
reset. A unit that only waits for an input, for downstream or for a memory reply has no work,
so its clock is stopped. The register does not change what the encoder produces or anything
else seen at the ports.

**IRQ_STATUS and IRQ_ENABLE**

Both registers have the same fields. IRQ_STATUS is W1C and IRQ_ENABLE is RW.

===== =========== ===== =====================================================================
Bits  Field       Reset Set when
===== =========== ===== =====================================================================
0     FRAME_DONE  0     A report becomes available, from the write manager or from an abort
1     ERROR       0     Any ERROR bit is set by an event, whether or not it was already 1
2     ABORT_DONE  0     An abort completes
===== =========== ===== =====================================================================

**ERROR**

===== ================ ====== ===== =========================================================
Bits  Field            Access Reset Set when
===== ================ ====== ===== =========================================================
0     PUSH_INVALID     W1C    0     A push is refused because the job fails a check or an
                                    abort is in progress
1     PUSH_FULL        W1C    0     A push is refused because four jobs are allocated
2     READ_BUS_ERROR   W1C    0     A read response carries SLVERR or DECERR
3     WRITE_BUS_ERROR  W1C    0     A write response carries SLVERR or DECERR
4     POP_EMPTY        W1C    0     REPORT_POP is written while no report is available
===== ================ ====== ===== =========================================================

A push that fails a check and meets a full queue sets both PUSH_INVALID and PUSH_FULL.

ERROR and IRQ_STATUS.ERROR are cleared separately. Clearing an ERROR bit leaves
IRQ_STATUS.ERROR set, and clearing IRQ_STATUS.ERROR leaves the ERROR bits set.

**LEVEL_IDC**

===== =========== ====== ===== ==============================================================
Bits  Field       Access Reset Description
===== =========== ====== ===== ==============================================================
7:0   LEVEL_IDC   RW     62    Value of ``level_idc`` for the jobs pushed from now on
===== =========== ====== ===== ==============================================================

Ring registers
~~~~~~~~~~~~~~

=========== ===== ====== ===== ==============================================================
Register    Bits  Access Reset Description
=========== ===== ====== ===== ==============================================================
RING_BASE   31:0  RW     0     Byte address of the ring. A value that is not a multiple of
                               64 is refused.
RING_SIZE   31:0  RW     4096  Ring size in bytes. A value that is not a multiple of 64, or
                               is below 4096 or above 2^31, is refused.
RING_RDPTR  31:0  RW     0     Offset up to which the host has consumed the ring. A value
                               not below RING_SIZE is refused.
RING_WRPTR  31:0  RO     0     Offset of the first byte not yet written
=========== ===== ====== ===== ==============================================================

Shadow job registers
~~~~~~~~~~~~~~~~~~~~

The shadow registers hold the parameters of the next job. They keep their values when a job
is pushed, so consecutive jobs need only the fields that change.

============= ======= ================= ===== ===============================================
Register      Bits    Field             Reset Description
============= ======= ================= ===== ===============================================
LUMA_ADDR     31:0    LUMA_ADDR         0     Byte address of the first luma line
CHROMA_ADDR   31:0    CHROMA_ADDR       0     Byte address of the first interleaved CbCr line
LUMA_STRIDE   15:0    LUMA_STRIDE       0     Bytes from one luma line to the next
CHROMA_STRIDE 15:0    CHROMA_STRIDE     0     Bytes from one chroma line to the next
SIZE          12:0    WIDTH             0     Frame width in pixels
SIZE          28:16   HEIGHT            0     Frame height in lines
SLICE_MBS     16:0    SLICE_MBS         0     Macroblocks per slice. The last slice of a
                                              frame may be shorter.
QP            5:0     QP                26    QP of every macroblock with rate control off,
                                              initial QP with it on
QP            13:8    QP_MIN            0     Lowest QP that rate control may choose
QP            21:16   QP_MAX            51    Highest QP that rate control may choose
QP            24      RC_ENABLE         0     1 turns rate control on
TARGET_BITS   31:0    TARGET_BITS       0     Frame target in bits for rate control
BYTE_CAP      31:0    BYTE_CAP          0     Hard cap on the frame size in bytes, 0 for none
OPTIONS       0       DEBLOCK_DISABLE   0     1 sets ``disable_deblocking_filter_idc`` to 1
OPTIONS       12:8    CHROMA_QP_OFFSET  0     ``chroma_qp_index_offset``, two's complement,
                                              -12 to 12
OPTIONS       18:16   AQ_STRENGTH       0     Strength of the activity-adaptive QP, 0 to 7,
                                              used only with RC_ENABLE 1
============= ======= ================= ===== ===============================================

**JOB_PUSH** and **REPORT_POP** take a write of any value. Their effect is described in `Jobs`_
and `Frame reports`_.

Report registers
~~~~~~~~~~~~~~~~

These registers show the oldest report. While REPORT_INFO.VALID is 0 all three read as zero.

============== ======= =========== ==========================================================
Register       Bits    Field       Description
============== ======= =========== ==========================================================
REPORT_INFO    0       VALID       A report is available
REPORT_INFO    5:4     JOB         Job slot of the report
REPORT_INFO    10:8    STATUS      Frame status, see `Frame reports`_
REPORT_OFFSET  31:0    OFFSET      Ring offset of the first byte of the frame
REPORT_BYTES   31:0    BYTES       Bytes written for the frame
============== ======= =========== ==========================================================

Jobs
----

A job is queued by writing the shadow registers and then JOB_PUSH. The push is checked while
it waits and is either accepted, which allocates the next job slot, or refused with
``o_pslverr``, which queues nothing. Slots are allocated in rotation (0, 1, 2, 3, 0 and so on
from reset), and the job slot of a frame appears in its report.

The push is refused with ERROR.PUSH_INVALID when any of these holds:

* WIDTH is 0, odd or above MAX_WIDTH,
* HEIGHT is 0, odd or above 4320,
* LUMA_ADDR, CHROMA_ADDR, LUMA_STRIDE or CHROMA_STRIDE is not a multiple of 16,
* LUMA_STRIDE or CHROMA_STRIDE is below WIDTH (a chroma line of NV12 holds WIDTH bytes),
* SLICE_MBS is 0,
* CHROMA_QP_OFFSET is below -12 or above 12,
* QP is above 51,
* RC_ENABLE is 1 and QP_MAX is above 51 or QP_MIN is above QP_MAX,
* BYTE_CAP is not 0 and below the job's floor (see `Byte cap floor`_),
* the job has more slices than LEVEL_IDC allows (see `Slices per picture`_),
* an abort is in progress in the cycle in which the push completes.

A push while four jobs are allocated is refused with ERROR.PUSH_FULL.

Slices per picture
~~~~~~~~~~~~~~~~~~

The standard bounds the slices of a picture in High profile through the level's MaxMBPS
(Table A-1) and SliceRate (Table A-4). The bound depends on the removal times of the pictures,
which the block does not know, so the check assumes the shortest interval between pictures that
the level allows for the frame size (clause A.3.1, item a). At that interval the bound of clause
A.3.3 becomes the rule checked at push::

    slices * SliceRate <= Max(frame_mbs, MaxMBPS / 172)

``slices`` is ``ceil(frame_mbs / SLICE_MBS)``, ``frame_mbs`` the job's macroblock count, and the
division by 172 is exact (not rounded). A frame that the host sends at a lower rate than the
level allows could legally have more slices, and such a job is refused all the same. LEVEL_IDC
values without a SliceRate (levels 1 to 2.2) and values that name no level set no limit.

=========== ============ ==========
level_idc   MaxMBPS      SliceRate
=========== ============ ==========
30          40,500       22
31          108,000      60
32          216,000      60
40          245,760      60
41          245,760      24
42          522,240      24
50          589,824      24
51          983,040      24
52          2,073,600    24
60          4,177,920    24
61          8,355,840    24
62          16,711,680   24
=========== ============ ==========

For example, a 1920x1080 job (8,160 macroblocks) at level 4.1 is accepted with SLICE_MBS 24
(340 slices) and refused with 23 (355 slices).

An accepted job holds the shadow fields as they were at the push, together with the values in
the table below. The queue passes the entry to every unit, which reads it by job slot.

================ ==========================================================================
Entry field      Value
================ ==========================================================================
``width_mbs``    WIDTH / 16, rounded up
``height_mbs``   HEIGHT / 16, rounded up
``frame_mbs``    ``width_mbs`` x ``height_mbs``
``level_idc``    LEVEL_IDC at the push
``idr_pic_id``   0 for the first job accepted after reset, then alternately 1 and 0. The
                 first job accepted after an abort takes the opposite of the last job
                 reported with FRAME_COMPLETE or FRAME_CAP_REACHED, or 0 when no job has
                 had such a report since reset. Consecutive frames reported with
                 FRAME_COMPLETE or FRAME_CAP_REACHED therefore differ.
================ ==========================================================================

Jobs start in push order. A job stays allocated until the host releases its report with
REPORT_POP, so at most four reports can wait and a push never overwrites a report that has
not been read. Frames follow each other through the pipeline without draining it.

Byte cap floor
~~~~~~~~~~~~~~

A nonzero BYTE_CAP must be at least the push floor of the encoding rules (Byte cap, Push
floor), which depends only on the job's macroblock count ``frame_mbs`` and its slice count
``ceil(frame_mbs / SLICE_MBS)``. A cap equal to the floor is accepted. The floor bounds the
frame when its first ``min(16, frame_mbs)`` macroblocks are coded in full and every later one
is reduced. Some values:

============ =========== ========== ===========
Frame        frame_mbs   SLICE_MBS  Floor
============ =========== ========== ===========
16x16        1           1          967
64x64        16          16         14,332
1920x1080    8,160       120        108,950
1920x1080    8,160       1          286,974
7680x4320    129,600     480        1,570,674
7680x4320    129,600     1          4,415,934
============ =========== ========== ===========

The check takes one step per wait state and does not divide by SLICE_MBS. For each of the two
bounds of the floor it takes the margin that BYTE_CAP leaves above the terms that do not depend
on the slice count, and refuses the job when a margin is negative or when ``frame_mbs`` exceeds
SLICE_MBS times the number of slices that the margin pays for.

Frame reports
-------------

The write manager reports each frame once every byte of it has its write response. The report
holds the ring offset of the frame's first byte, its size in bytes and its status. Every
accepted job gets exactly one report, from the write manager or from an abort.

====== ================= ==================================================================
Code   Status            Meaning
====== ================= ==================================================================
0      FRAME_COMPLETE    The frame was written whole
1      FRAME_CAP_REACHED The frame was written whole, with its last macroblocks reduced to
                         stay within the byte cap
2      FRAME_ABORTED     The frame had started when an abort requested through CTRL ended it
3      FRAME_READ_ERROR  The frame had started when a read error ended it
4      FRAME_WRITE_ERROR The frame had started when a write error ended it
5      FRAME_CANCELLED   An abort ended the job before the frame started
====== ================= ==================================================================

Reports are read in push order. REPORT_INFO, REPORT_OFFSET and REPORT_BYTES show the oldest
allocated job, and only once its report has arrived. A later job whose report is already
there stays hidden until every older job has been popped. Writing REPORT_POP releases the
shown report and its job slot. With no report shown, REPORT_POP is refused with
``o_pslverr`` and ERROR.POP_EMPTY.

Interrupt
---------

``o_irq`` is a registered level. It is high in a cycle exactly when IRQ_STATUS AND IRQ_ENABLE
was nonzero in the previous cycle, so it rises one cycle after an enabled cause is recorded
and falls one cycle after the last enabled cause is cleared or disabled. A cause recorded
while its enable is 0 stays in IRQ_STATUS and raises ``o_irq`` one cycle after the enable is
written.

Bitstream ring
--------------

The write manager writes the byte stream into the ring from RING_BASE to RING_BASE +
RING_SIZE - 1 and wraps to RING_BASE at the end. RING_WRPTR is the offset of the first byte
not yet written, and RING_RDPTR is the offset of the first byte that the host has not yet
consumed. Equal pointers mean that the ring is empty. The writer never lets its pointer reach
the read pointer, so at most RING_SIZE - 1 bytes are unread, and it waits while the ring is
full. The host finds (RING_WRPTR - RING_RDPTR) modulo RING_SIZE bytes ready, reads them and
then writes the new RING_RDPTR.

RING_WRPTR moves only after the write response for every byte below it has arrived, so bytes
below it can be read at once. A frame ends with a partial 8-byte beat written with WSTRB, and
the next frame continues in the same beat with strobes on its own bytes only. Frames are
therefore packed without padding, and a frame starts at the offset given in its report.

No interrupt marks progress in the ring, and a frame that is larger than the free space
completes only if the host frees space while the frame is written. A host that frees space
only when it takes frame reports must keep RING_SIZE above the bytes of every frame that it has
not consumed plus the largest frame in work. A nonzero BYTE_CAP bounds that frame.
Any other host must poll RING_WRPTR while frames are written.

RING_BASE and RING_SIZE are accepted only while no job is allocated and no abort is in
progress. An accepted write restarts the writer at offset 0 and sets RING_RDPTR and
RING_WRPTR to 0. The ring must not wrap past the top of the 32-bit address space. This is not
checked.

RING_RDPTR is accepted at any time, also while a job is allocated or an abort is in progress.
The host must only move it forward over bytes that RING_WRPTR has shown as written. Any other
value below RING_SIZE is accepted as it is, and the writer then treats the bytes from
RING_RDPTR up to RING_WRPTR as unread, so such a value can only stop the writer early or let it
overwrite bytes that the host has not read.

AXI read manager
----------------

The read manager fetches the NV12 source of each frame one macroblock row at a time. Luma is
read from LUMA_ADDR with LUMA_STRIDE, and the interleaved CbCr plane, HEIGHT / 2 lines of WIDTH
bytes, from CHROMA_ADDR with CHROMA_STRIDE. The padding to whole macroblocks is made inside
the block, so no byte beyond the last 16-byte word of a line that holds pixels is read, and
no line at or below HEIGHT.

Bursts are INCR with 16-byte beats and at most 16 beats, and a burst never crosses a 4 KB
boundary. Every burst uses ID 0, so the data returns in order, and RID must be 0. Up to
READ_OUTSTANDING bursts are in flight. ARCACHE is 4'b0011 (normal, non-cacheable, bufferable)
and ARPROT is 3'b000. RREADY is low only while the internal buffers are full.

An RRESP of SLVERR or DECERR on any beat sets ERROR.READ_BUS_ERROR and starts an abort. OKAY
and EXOKAY are both taken as success, and the data of the beat is used. During an abort,
bursts are presented only as `Abort`_ allows, and the data of every burst presented is
accepted and dropped up to its RLAST.

AXI write manager
-----------------

The write manager writes the byte stream into the ring in INCR bursts of 8-byte beats with at
most 16 beats. A burst never crosses a 4 KB boundary or the end of the ring. Every burst uses
ID 0, so the responses return in order, and BID must be 0. AWCACHE is 4'b0011 and AWPROT is
3'b000. WSTRB has all bits set except on a beat that holds fewer than 8 new bytes, and its set
bits are contiguous. Only the first beat of a burst can start above lane 0 and only the last
can end below lane 7. The write pointer moves after the write response of the burst that
covers the bytes.

At most 4 write bursts are outstanding. A burst counts from the first cycle in which AWVALID
is high for it until the cycle in which its response is taken, so AWVALID stays low while 4
bursts are outstanding, except in a cycle in which a response is taken. ``o_bready`` is high in
every cycle outside reset, and a response is taken in the first cycle in which BVALID is high.

Write data never comes before its address. The first beat of a burst can be valid in the same
cycle as the burst's AWVALID or in any later cycle, and the beats follow the addresses in
order. The manager does not wait for AWREADY before it asserts WVALID. Once the address of a
burst is presented and the beats of the bursts before it have been sent, its first beat
follows whether or not the address has been accepted. Nor does the manager wait for WREADY
before it asserts AWVALID. It therefore works with a subordinate that accepts an address only
once it sees the data, as AXI allows.

The manager has no time-out on the response. While BVALID is held off it sends the data of
every burst whose address it has presented, presents no address beyond the limit above, and
then waits. The encoder stalls behind it as it does behind a full ring, nothing is dropped and
no error is recorded. RING_WRPTR and the frame reports wait for the responses, and an abort
started meanwhile ends only after the last response has been taken.

Because frames are packed, the first beat of a burst can rewrite the 8-byte word that the last
beat of the previous burst wrote, with strobes on the other bytes. Both bursts use ID 0, so the
interconnect keeps them in order as AXI requires for one ID.

A BRESP of SLVERR or DECERR sets ERROR.WRITE_BUS_ERROR and starts an abort. OKAY and EXOKAY are
both taken as success. During an abort, burst addresses are presented only as `Abort`_
allows, every data beat of a presented address is sent, and the abort waits for every write
response.

Errors
------

================== ============================== ===========================================
ERROR bit          Cause                          Effect
================== ============================== ===========================================
PUSH_INVALID       Push of an invalid job, or a   ``o_pslverr``, nothing queued
                   push during an abort
PUSH_FULL          Push with four jobs allocated  ``o_pslverr``, nothing queued
READ_BUS_ERROR     RRESP of SLVERR or DECERR      Abort, started frames report
                                                  FRAME_READ_ERROR
WRITE_BUS_ERROR    BRESP of SLVERR or DECERR      Abort, started frames report
                                                  FRAME_WRITE_ERROR
POP_EMPTY          REPORT_POP with no report      ``o_pslverr``, nothing released
================== ============================== ===========================================

Every ERROR event also sets IRQ_STATUS.ERROR. The other refusals of the register port
(unmapped address, read-only register, partial strobe, refused ring value or ring
configuration) are signalled by ``o_pslverr`` alone.

Abort
-----

An abort is started by writing 1 to CTRL.ABORT, or by a read or write error response. It ends
all work in the block. Every unit drops its work and returns to idle, and no frame starts. From
the second cycle of the abort on, neither AXI manager presents a new burst. A burst issued in
the cycle before the abort began can appear in its first cycle, and it completes like the
bursts already issued, as described above. STATUS.ABORTING is 1 for the whole abort.

The abort ends when every unit is idle and nothing is outstanding on either AXI port, and it
lasts at least two cycles. At its end, every allocated job without a report gets one, with 0
bytes and RING_WRPTR as its offset. A job whose frame had started reports FRAME_ABORTED, or
FRAME_READ_ERROR or FRAME_WRITE_ERROR when a read or write error started the abort, and a job
that had not started reports FRAME_CANCELLED. IRQ_STATUS.ABORT_DONE is set at the same time,
and IRQ_STATUS.FRAME_DONE too when at least one report was written. The jobs stay allocated
until their reports are popped. An abort while nothing is queued and every unit is idle lasts
two cycles and still sets ABORT_DONE, at the second clock edge after the one at which the CTRL
write completes.

When CTRL.ABORT and an error response, or a read and a write error, start an abort in the same
cycle, a read error takes precedence over a write error, and both over CTRL. An error response
during an abort sets its ERROR bit and IRQ_STATUS.ERROR but does not change the status of the
reports.

The write pointer, the ring contents below it and the ring registers stay as they are. A
frame that was partly written leaves its bytes between its start offset and RING_WRPTR, and
the next frame starts at RING_WRPTR.

Reset
-----

No port accepts a transfer while ``i_rst_n`` is low. The outputs are held as in the table below, and
every unit clock runs so that the whole block sees the reset.

================================================== ===========================================
Output                                             While ``i_rst_n`` is low
================================================== ===========================================
``o_pready``, ``o_pslverr``, ``o_prdata``          0, so no register transfer completes
``o_arvalid``, ``o_awvalid``, ``o_wvalid``         0
``o_rready``, ``o_bready``                         0, so no read data or write response is
                                                   taken
``o_irq``                                          0 from the second cycle of the reset. It is
                                                   a register with a synchronous reset and can
                                                   stay high in the first cycle.
================================================== ===========================================

The reset returns every register to its reset value, so the ring must be programmed again. The
queue is emptied without reports, job slots are allocated from 0 again and ``idr_pic_id``
restarts at 0. The ring contents are not touched.

A register transfer can stay on the bus through a reset of the block alone, because its
requester is not reset. An access phase whose setup phase the block did not see, because it
came before the reset or in a cycle with ``i_rst_n`` low, is refused. ``o_pready`` and
``o_pslverr`` rise together one cycle after the first cycle of the access phase with
``i_rst_n`` high, which gives the transfer one wait state. The transfer has no effect. A read
returns 0, and a write changes no register, starts no push, pop or abort and sets no ERROR
bit.

The first cycle in which ``i_rst_n`` is high can hold the setup phase of a transfer, which then
completes like any other, with zero wait states or seven for a push. Both managers start with
nothing outstanding and issue no burst before a job has been pushed.

Bursts in flight when the reset is asserted are abandoned, and the block does not expect their
data or responses after the reset. The AXI interconnect behind both managers must therefore be
reset together with the block whenever a burst can be outstanding. The block can be reset alone
while STATUS.BUSY is 0, for example once an abort has set ABORT_DONE, because nothing is then
outstanding on either port.

Units and the job queue
-----------------------

Inside the block, alr_regs holds the queue and offers the oldest allocated job that has not
started to alr_fetch. The signals below form the contract between the queue and the units.

====================== ===================================================================
Signal                 Rule
====================== ===================================================================
``o_jobs``             Entry of every job slot. It is written at the push and does not
                       change while the slot is allocated.
``o_start_valid``      The oldest allocated job that has not started, never during an abort.
                       Held with a stable ``o_start_frame`` until ``i_start_ready``, unless an
                       abort begins.
``o_start_frame``      Job slot and ``frame_seq``, the count of started frames modulo 4. It
                       restarts at 0 after reset and after an abort.
``i_report_valid``     One cycle per frame, for a started job without a report, after every
                       write response of the frame. Ignored while ``o_flush`` is high.
``i_read_error``       High in every cycle in which ``alr_fetch`` takes a read data beat with
                       RRESP[1] set, also during an abort and after an earlier error of the
                       frame. Every such cycle sets ERROR.READ_BUS_ERROR and IRQ_STATUS.ERROR,
                       and outside an abort starts one.
``i_write_error``      High for one cycle after every write response with BRESP[1] set that
                       ``alr_nal`` takes, also during an abort and after an earlier error of
                       the frame, with the same effect on ERROR.WRITE_BUS_ERROR
``o_flush``            High during an abort, at least two cycles
``i_unit_idle``        One bit per unit in CLK_FORCE order, high when the unit has nothing in
                       flight. ``o_flush`` falls after the first cycle, from the second cycle
                       of the abort on, in which every bit is high.
``o_ring_restart``     High for one cycle after an accepted RING_BASE or RING_SIZE write, with
                       the new values already on ``o_ring_base`` and ``o_ring_size``
``o_ring_rdptr``       RING_RDPTR, new values one cycle after the write
``o_ring_rdptr_moved`` Outside reset and the first cycle after it, high in exactly the cycles
                       in which ``o_ring_rdptr`` differs from its value in the cycle before,
                       one cycle after an accepted RING_RDPTR write of a new value or a
                       RING_BASE or RING_SIZE write that clears a nonzero pointer. A write of
                       the value already held gives no pulse. A reset clears it.
====================== ===================================================================

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one register, job slot or
resource in the same cycle. Where the order is free the table says so.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Push and a slot being freed
     - Slots are freed only by REPORT_POP, which is itself a register write, so a push and a
       pop never complete in the same cycle. A push that follows the pop with no idle cycle
       between the transfers sees the freed slot and is accepted.
   * - Push while four jobs are allocated
     - Refused with ERROR.PUSH_FULL after the usual seven wait states. No slot or report is
       overwritten. When an abort is in progress in the cycle in which the push
       completes, ERROR.PUSH_INVALID is set as well.
   * - Push and an abort
     - CTRL and JOB_PUSH are both register writes and never meet. When an error response
       starts an abort in the cycle in which a push completes, the push is accepted first and
       its job reports FRAME_CANCELLED at the end of the abort. An abort still in progress in
       the cycle in which the push completes makes it refused with ERROR.PUSH_INVALID. An
       abort that has ended by then does not, even if it began during the wait states of the
       push.
   * - W1C and a hardware set of the same bit
     - The set wins and the bit stays 1, so no event is lost. Other bits written with 1 are
       cleared. This holds for every bit of IRQ_STATUS and ERROR, whether a bus response, a
       report or the end of an abort sets it. IRQ_STATUS and ERROR are the only writable
       registers that the hardware also changes, so this is the only case of a register write
       meeting a hardware update.
   * - RING_RDPTR write and the writer's full test
     - The new read pointer reaches the writer one cycle after the write completes. The
       writer may test for a full ring against the old value in that cycle, which only delays
       it. The order is free.
   * - Report and the start of an abort
     - A report that arrives in the cycle in which the abort is requested is kept. A report
       that arrives while the abort is in progress is dropped, and the job gets its report
       from the abort.
   * - Frame start and the start of an abort
     - A frame that alr_fetch takes in the cycle in which the abort is requested counts as
       started and reports FRAME_ABORTED (or the error status).
   * - Abort request during an abort
     - CTRL.ABORT has no effect. An error response has the effect given in `Abort`_.
   * - Two abort causes in one cycle
     - One abort, with the precedence given in `Abort`_.
   * - A write address and its data
     - The first beat can be valid in the cycle of the address or later, never earlier, and
       its WVALID does not wait for AWREADY (see `AXI write manager`_).
   * - A new write burst and the fourth outstanding one
     - AWVALID of the new burst stays low until a response is taken. It can rise in the
       cycle in which the response is taken.
   * - Report and REPORT_POP
     - They concern different slots, because only a reported job can be popped, and both take
       effect.
   * - End of an abort and REPORT_POP
     - Both take effect. The popped job already had its report and is not reported again.
   * - Read of a register and a hardware update of it in the same cycle
     - The read returns the contents before the update (STATUS, IRQ_STATUS, ERROR,
       RING_WRPTR and the report registers). The change is visible to the next transfer.
   * - Ring configuration while a job is allocated or during an abort
     - Refused with ``o_pslverr``. The ring registers, the read pointer and the writer are
       unchanged.
   * - RING_RDPTR write while a job is allocated or during an abort
     - Accepted. The writer uses the new value as described in `Bitstream ring`_.
   * - Register transfer in the first cycle after reset
     - A transfer whose setup phase is in that cycle is accepted normally, with zero wait
       states (seven for a push). An access phase in that cycle is refused, as described in
       `Reset`_.
   * - Reset during a transfer
     - ``o_pready`` is low while ``i_rst_n`` is low. The transfer is then refused with
       ``o_pslverr`` and has no effect, as described in `Reset`_.
   * - Reset and any other request
     - The reset wins. Bursts in flight, an abort in progress and reports not yet popped are
       dropped, as described in `Reset`_.
