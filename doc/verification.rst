Verification
============

The encoder is verified against the reference model (see Reference model) and against ffmpeg.
Every unit with its own testbench is checked with vectors from the model, and the top-level
testbench drives ``alr_top`` the way a host does: it programs the ring, queues jobs through
the register port, reads the bitstream from the ring and compares every frame with the model's
stream bit for bit before ffmpeg decodes it. Nothing that a test expects comes from the design.

Top-level testbench
-------------------

The testbench ``tb_top`` is in ``dv/top/top/`` and is built once per variant (see `Variants and cases`_).
It contains these components:

======================== ============================ =====================================================
Component                Source                       Role
======================== ============================ =====================================================
Design                   ``rtl/top/alr_top.sv``       With MAX_WIDTH and READ_OUTSTANDING of the variant
APB task layer           ``dv/tb/alr_apb_driver.sv``  Register transfers with 0 to 2 idle cycles between them,
                                                      in which transfers to other completers are driven
AXI read memory          ``dv/tb/alr_axi_rd_mem.sv``  Source frames at the job's addresses and strides,
                                                      a read latency range (1 to 300 cycles by default),
                                                      random AR and R stalls of 1 cycle or of up to a set
                                                      length, SLVERR on an address range, an error on any
                                                      read of a word that holds no pixel
Ring memory              ``dv/tb/alr_axi_wr_ring.sv`` AXI write subordinate with random AW, W and B stalls
                                                      of the same kind, a write response latency range,
                                                      SLVERR on a chosen burst, burst, strobe and free-space
                                                      checks, and the host's ring reader
Meter                    ``tb_top_meter.sv``          Loop, channel and clock-gate probes, power check
Host                     ``tb_top.sv``                Command list, register traffic, report and stream
                                                      checks, ffmpeg, result tables
======================== ============================ =====================================================

The simulation starts from random register contents (``+verilator+rand+reset+2``) with
assertions enabled, and every case starts with a reset. A global watchdog stops the run after
``+max_cycles`` (40 million by default), and the host stops a case that makes no progress (no
push, report, ring pointer move or checked frame) for 400,000 cycles.

Host loop
~~~~~~~~~

After reset the host reads ID as soon as ``i_rst_n`` is high, checks STATUS
and RING_WRPTR, enables every interrupt cause and programs RING_BASE and RING_SIZE. It then
repeats these steps until the case is done:

#. Push the next job when fewer than four are allocated. Only the shadow registers that differ
   from the last pushed job are written, and the push must complete with seven wait states.
#. Read IRQ_STATUS. When a cause is set, ``o_irq`` must be high in the next cycle. The causes
   are cleared, ERROR is read and cleared on an ERROR cause, and on FRAME_DONE the reports are
   read and popped until REPORT_INFO.VALID is 0.
#. Read RING_WRPTR and hand it to the ring reader, collect the bytes it has read and write its
   pointer back to RING_RDPTR.
#. Check every report whose bytes have all been read, in push order.

The ring reader takes between 1 and 16 bytes in 70% of the cycles by default, so the ring
also fills when a frame is larger than the ring.

The APB bus is shared with other completers. Between the block's own transfers the task layer
drives transfers to them, each a setup phase followed by access phases in which PENABLE is high
with PSEL low and PADDR, PWRITE, PWDATA and PSTRB carry random values. With two idle cycles
between the block's transfers, the second is such an access phase with a probability of 50%
(``+other_penable=P`` sets P).

Checks
~~~~~~

=================== ============================================================================
Check               Rule
=================== ============================================================================
Stream              The bytes of a complete frame equal the model's stream for that job and its
                    ``idr_pic_id`` (see `Case files`_).
Decoding            ``ffmpeg -v error -i f.264 -f rawvideo -pix_fmt yuv420p out.yuv`` exits with
                    0 and prints nothing. With deblocking disabled ``out.yuv`` equals the
                    model's reconstruction byte for byte, otherwise it holds W x H x 3 / 2 bytes.
Report              Reports arrive in push order with the slot of the oldest job. A complete
                    frame starts where the previous frame ended and has the model's size. Its
                    status is FRAME_CAP_REACHED when the model reduced a macroblock of it and
                    FRAME_COMPLETE otherwise.
Byte cap            A frame with a nonzero BYTE_CAP puts at most BYTE_CAP bytes into the ring.
Abort               A job that had started reports aborted, or the error status of the bus
                    error that started the abort, and a job that had not started reports
                    cancelled. Such reports have 0 bytes and RING_WRPTR as their offset. The
                    bytes written before the abort are a prefix of the model's streams of the
                    started jobs, and STATUS shows no active frame once ABORT_DONE is set.
Errors              ERROR shows a bus error only while an error is injected and no other bit
                    outside a refused push. Every injected error is reported by some frame.
Register port       PSLVERR only where a refusal is expected. Zero wait states, except seven on
                    JOB_PUSH. A refused push leaves STATUS.ALLOCATED as it was and sets its
                    ERROR bit.
Reset               The first transfer after reset, set up in the first or second cycle in which
                    ``i_rst_n`` is high (the first after ``first_access exact=1``), returns the
                    ID with no wait state. STATUS and RING_WRPTR read 0.
Bins                The bins of a frame on the two channels between the units alr_se and
                    alr_cabac, less those of withdrawn codings, equal the model's count, and the
                    bypass bins announced on the regular channel equal those sent on the bypass
                    channel. The macroblocks sent as I_PCM are those that the model converted,
                    with 384 samples each. After a conversion the bypass bins sent must be at
                    least those announced less the withdrawn ones.
Coefficient slots   Macroblock ``k`` of the loop writes its luma record into slot ``k mod 6``.
Macroblock bits     The bits of every macroblock that alr_cabac reports to alr_rc
                    (``mb_bits_valid`` and ``mb_bits``) equal the model's, arrive once each and
                    in coding order, and a complete frame has reported all of its macroblocks.
                    A fault names the job, ``mb_addr``, the model's bits and the observed bits.
                    Only the first fault of a job is reported. No macroblock may exceed 3,200
                    bits.
Power               See `Power`_.
Bus protocol        Checked by the memory models (bursts, strobes, 4 KB and ring ends, valid held
                    until ready, nothing valid in reset, free ring space) and by the assertions
                    of the design.
Write bursts        In every variant, at most 4 write bursts are outstanding, each counted from
                    its first AWVALID until its response is taken, no W beat comes before the
                    AWVALID of its burst, and BREADY is high outside reset
                    (``tb_top_write_watch``).
Ring pointer        Every RING_WRPTR that the host reads lies at or before the end of the newest
                    burst whose response has been taken.
=================== ============================================================================

The meter finds a withdrawn coding on the regular channel. The two bins before the first
``REG_PCM`` entry of a macroblock are its I_PCM ``mb_type`` bin and terminate bin. Bins sent
between the last entry with ``mb_end`` (or the slice start) and these two belong to the
withdrawn coding. When there are none, the withdrawn coding was sent whole and is the one that
ended with that ``mb_end``.

Register port check
~~~~~~~~~~~~~~~~~~~

The ``ports`` statement drives the register port directly, with no idle cycle between
transfers, and expects every response, wait state count and read value from the interface
specification. It checks, in order:

#. A pending enabled interrupt is dropped by a reset, and a write set up in the first cycle out
   of reset completes. Every register then reads its reset value.
#. A push set up in the first cycle out of reset is refused on the reset shadows.
#. Writing all ones to each read-write register reads back only its listed bits.
#. Unmapped and unaligned addresses are refused on read and write and return zero, and writes
   to read-only registers are refused and change nothing.
#. Writes with a partial strobe, to CTRL, JOB_PUSH and REPORT_POP among others, are refused
   without an effect or an ERROR bit (seven wait states on JOB_PUSH), and reads ignore
   ``i_pstrb``. Write-only registers read as zero, and no read has a side effect.
#. ``o_irq`` takes a new level exactly one cycle after the transfer that records, enables,
   clears or disables a cause, and ERROR and IRQ_STATUS.ERROR are cleared separately.
#. An abort with nothing queued shows ABORTING in the read right after the CTRL write and
   sets ABORT_DONE alone, and CTRL writes without bit 0 start none. ABORT_DONE is recorded at
   the second edge after the CTRL write (``o_irq`` rises in the third cycle), and an
   IRQ_STATUS clear that completes at that edge leaves ABORT_DONE set.
#. Refused and accepted RING_BASE, RING_SIZE and RING_RDPTR values, and RING_RDPTR set to 0
   by an accepted ring write.
#. With two jobs allocated, ring configuration is refused and RING_RDPTR accepted. An abort
   while read bursts of the first frame are in flight refuses a push and a RING_BASE write,
   and ends with FRAME_ABORTED for the started job and FRAME_CANCELLED for the other, shown in
   push order with 0 bytes at RING_WRPTR.
#. The block is then reset alone, with the memory models kept out of the reset.

Over the whole run of the variant the testbench also counts cycles in which ``o_prdata`` is
nonzero outside a completing read, ``o_pslverr`` is high without ``o_pready``, a register or
AXI output is active in reset (``o_irq`` only from the second cycle of the reset), or ARID,
ARCACHE or ARPROT differ from their constants. The check fails on any such cycle.

Transfers across a reset
~~~~~~~~~~~~~~~~~~~~~~~~

The ``reset_transfer`` statement resets the block alone, with the memory models kept out of
the reset, while a register transfer is on the bus. The requester of an APB transfer can leave
its access phase only through PREADY, so it keeps PSEL, PENABLE and the transfer on the bus
through the reset. Cycles are counted from the first cycle of each transfer, and the reset is
low for three cycles.

======================================== ===================== ===============================
Transfer                                 Reset                 Expected response
======================================== ===================== ===============================
Read of ID, setup in cycle 0             Cycles 1 to 3         Refused in cycle 5
Write of IRQ_ENABLE, setup in cycle 0    Cycles 1 to 3         Refused in cycle 5
Push, setup in cycle 0                   Cycles 3 to 5         Refused in cycle 7
Read of ID, setup in cycle 2             Cycles 0 to 2         Refused in cycle 4
Write of IRQ_ENABLE, setup in cycle 2    Cycles 0 to 2         Refused in cycle 4
Read of ID, setup in cycle 3             Cycles 0 to 2         ID in cycle 4
Write of IRQ_ENABLE, setup in cycle 3    Cycles 0 to 2         Accepted in cycle 4
======================================== ===================== ===============================

A refused transfer has ``o_pready`` and ``o_pslverr`` high together one cycle after the first
access cycle out of reset, and read data 0. After each transfer ERROR, IRQ_STATUS and STATUS
read 0, IRQ_ENABLE holds only what the accepted write wrote, and a read of ID and a write and
read-back of IRQ_ENABLE complete with zero wait states. Two access phases of writes to another
completer, with PENABLE high for three cycles, PSEL low and the addresses of IRQ_ENABLE and
CTRL, must get no ``o_pready`` or ``o_pslverr`` and change neither register.

Error responses in an abort
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``abort_errors`` statement runs four trials on a 64x32 job, for the read and the write
port and for each way in which an abort starts. In each, every response of that port for the
job is SLVERR, and the testbench holds the responses back until the number of bursts in flight
has not changed for 500 cycles. At least two bursts must be held. The default build holds 8
read bursts and the 1920 build 2, and both hold 3 write bursts. ERROR and IRQ_STATUS are
cleared, and the abort is started in one of two ways:

* by a CTRL.ABORT write,
* by letting one response through, after which ERROR must show the bit of the port, and ERROR
  and IRQ_STATUS are cleared again.

500 cycles later STATUS must still show ABORTING. The other responses are then let through,
all during the abort. After ABORT_DONE, ERROR must hold exactly the bit of the port,
IRQ_STATUS must read 7, and the report must show FRAME_ABORTED after the CTRL write, or
FRAME_READ_ERROR or FRAME_WRITE_ERROR after an error, with 0 bytes at RING_WRPTR.

Case files
----------

A case is a text file in ``dv/tests/cases/top/``. Each line is a statement followed by
``key=value`` fields, and ``#`` starts a comment. Statements run in order, and a job line
queues the job for pushing without waiting for it.

================================= ==============================================================
Statement                         Effect
================================= ==============================================================
``job FIELDS``                    One job, pushed when the queue has room
``drain``                         Wait until every job has been reported and checked
``wait_irq``                      Push the queued jobs and wait for ``o_irq`` without polling
``hold cycles=N``                 Stop the ring reader for N cycles
``write_stall cycles=N``          Hold AWREADY and WREADY low for N cycles
``abort at=N``                    Write CTRL.ABORT after N cycles, then wait for ABORT_DONE
``abort read=N``                  The same once N read bursts are outstanding
``abort full=N``                  Stop the ring reader and abort once no write beat has been
                                  sent for N cycles with more than half of the ring unread
``reset at=N``                    Reset after N cycles
``reset read=N``, ``write=N``     Reset once N read or write bursts are outstanding
``abort mb=N``, ``reset mb=N``    Reset, or start the CTRL.ABORT write, in the first cycle
                                  in which N macroblocks have left the loop since the
                                  statement and alr_fd is busy
``abort rc=N``                    Start the CTRL.ABORT write, with no idle cycles before it,
                                  once N macroblocks have left the loop since the statement
                                  and a stream count has entered the cap stages of alr_rc
                                  (byte-capped frames of more than 16 macroblocks only). The
                                  test fails unless alr_rc is busy in the first cycle of the
                                  flush.
``read_error job=NAME row=R``     SLVERR on reads of luma macroblock row R of a job, or the
                                  response given by ``resp=`` (``exokay``, ``decerr``). An
                                  EXOKAY response is expected to pass as OKAY.
``write_error``                   SLVERR on the next write burst, or the response of ``resp=``
``ports``                         The register port check (see `Register port check`_)
``reset_transfer``                The check of transfers across a reset (see `Transfers across
                                  a reset`_)
``abort_errors``                  The check of error responses in an abort (see `Error
                                  responses in an abort`_)
``arready value=0``               Hold ARREADY low from the next cycle without ARVALID, so that
                                  no read burst is issued, until ``arready value=1`` or until
                                  64 cycles after the CTRL write of the next abort
``random_narrow count=N seed=S``  N jobs one macroblock wide under target-bits rate control
                                  with random widths, heights, QP fields, targets, adaptive
                                  quantization strengths, deblocking and slice sizes, whose
                                  lines repeat for random runs, all drawn from seed S
``clk_force value=V``             Write CLK_FORCE
``first_access exact=1``          After every later reset, set up the first read in the first
                                  cycle in which ``i_rst_n`` is high
``clear_errors``                  Drain, then inject no more errors
``ring base=B size=S``            Drain, then program the ring (default 0x40000000, 64 KB)
``level value=L``                 Write LEVEL_IDC
``bus FIELDS``                    Read and write response latency ranges
                                  (``read_latency=A:B``, ``b_latency=A:B``), stall percentages
                                  of each channel, the longest stall (``stall_run``) and the
                                  host reader's pause percentage and rate
================================= ==============================================================

An abort waits until the jobs listed before it have been pushed, or four are allocated, before
it tests its condition. Jobs after a reset are those listed after the ``reset`` line. Jobs
listed before it that were not yet pushed are dropped, as the queue is.

=================== ============== ==============================================================
Job field           Default        Meaning
=================== ============== ==============================================================
``name``            ``jobN``       Name in messages and tables
``content``                        Content of ``gen_content.py``, with ``:F`` for frame F
``pixels``                         Pixel file in ``dv/tests/cases/top/pixels/`` used instead of
                                   the content. Each line gives a plane (``y`` or ``uv``), a line
                                   or range of lines (``1-6``) and the bytes of each of those
                                   lines in hex.
``size``                           Width and height in pixels
``qp``              26             QP field
``slice``           ``frame``      Macroblocks per slice
``luma_stride``,    width rounded  Line strides in bytes
``chroma_stride``   up to 16
``luma_addr``,      own 16 MB      Plane addresses
``chroma_addr``     region
``chroma_offset``   0              CHROMA_QP_OFFSET
``deblock``         1              0 sets DEBLOCK_DISABLE
``expect``          ``ok``         ``invalid`` for a push that must be refused
``full_push``       0              1 tries the push once while four jobs are allocated, which
                                   must be refused with PUSH_FULL
``byte_cap``        0              BYTE_CAP in bytes, or ``floor``, ``floor+N`` or ``floor-N``
                                   from the model's push floor of the job
``rc``, ``qp_min``, 0, 0, 51, 0    QP.RC_ENABLE, QP.QP_MIN, QP.QP_MAX and TARGET_BITS
``qp_max``,
``target``
``aq``              0              OPTIONS.AQ_STRENGTH. With ``rc=1`` the four rate-control
                                   fields are also passed to the model
``require``                        Properties that the model's trace must show (see below)
=================== ============== ==============================================================

``dv/scripts/top_prepare.py`` turns a case into a command list in the test's build folder. For
every accepted job it generates the content, cuts out the frame, and runs the model with the
job's parameters, LEVEL_IDC and ``idr_pic_id``. The model reads NV12 with a stride equal to the
width, and the testbench places the frame into the read memory with the job's strides. A
requirement that the trace does not show fails the prepare step, so a case cannot silently lose
what it was written for:

======================== ===========================================================================
Requirement              The model's trace must show
======================== ===========================================================================
``last_i8``              The last macroblock of the frame is Intra 8x8
``fourth:N``             N consecutive 8x8 blocks in coding order won by their fourth candidate
``alternate:N``          N changes between Intra 16x16 and Intra 8x8 from one macroblock to the next
``ranks:N``              At least N 8x8 blocks won by the candidate of each rank, first to fourth
``carry:N``              A carry through at least N outstanding bits whose bytes lie within one byte
                         of an emulation prevention byte
``terminate:N``          At least N terminate bins that directly follow four regular bins, with
                         every value of the slice's regular and terminate bin count modulo 4 and at
                         least one of them ending a slice
``zero_words:N``         At least N ``cabac_zero_word`` in the stream
``dense_end:N``          At least N ``end_of_slice_flag`` bins of value 1 that follow four regular
                         bins on the regular channel (bypass bins between them allowed), with every
                         value of the slice's regular and terminate bin count modulo 4
``wrap_in_padding``      The ring end falls inside the frame's ``cabac_zero_word`` padding, with at
                         least one padding byte on each side of it
``wrap_after_padding``   The frame ends with ``cabac_zero_word`` padding exactly at the ring end
``i8_cbp0:N``            At least N Intra 8x8 macroblocks with a coded block pattern of 0 are
                         quantized with another QP than the macroblock before them in the slice
``slice_qp:N``           At least N slices whose QP differs from the slice before
``i8_cbp0_all:N``        Every Intra 8x8 macroblock of the frame has a coded block pattern of 0, and
                         at least N of them are quantized with another QP than the macroblock before
                         them in the slice
``cap_row:N``            A macroblock reduced by the byte cap before row N
``cap_escapes:N``        At least N emulation prevention bytes between the model's counts ``A`` of the
                         last full macroblock and of the last macroblock
``pcm:N``, ``coded:N``   At least N macroblocks converted to I_PCM, or not converted
``pcm_first:N``,         At least N converted macroblocks that are the first, or the last, of a
``pcm_last:N``           slice of two or more macroblocks
``pcm_alone:N``          At least N converted macroblocks that form a slice of their own
``pcm_left:N``,          At least N macroblocks, not converted, whose left, or upper, neighbour in
``pcm_top:N``            the slice is converted
``largest:N``            A macroblock of at least N bits in the stream
======================== ===========================================================================

The carry requirement is found by encoding the bin trace again in the script, checking the
result against the model's slice data, and locating the emulation prevention bytes in the
model's NAL units.

The model also writes its macroblock report (``--mb-report``, see Reference model), and the
prepare step checks every line of it against the Macroblock size rules. A macroblock has at
most 3,200 bits in the stream, and its bits to rate control equal them. It is converted when
its bits as decided pass 3,200 or its final bits as decided pass 16,000, and otherwise not. A
converted macroblock has a weight above 1,600, and one that is not converted keeps the bits
it was decided with. The bits and the conversion of every macroblock are written to
``job_N_bits.txt`` for the testbench. A model without the report gives the bits of its
macroblock trace and no conversions, and a case that requires a conversion count then fails
in the prepare step.

Which frames are written whole before an abort is known only in the simulation, so the prepare
step codes every job whose ``idr_pic_id`` an abort can decide (see Interface, Jobs) with both
values. These are the jobs listed after the first abort, read error or write error since the
last reset, and of the jobs listed before one of them since the host last drained the queue,
those beyond the first four before an abort, those after the job that a read error hits and
all but the first before a write error. The testbench takes the value from the report statuses
read in push order:

* The first job after a reset takes 0.
* A job after one whose frame was written whole (FRAME_COMPLETE or FRAME_CAP_REACHED) takes the
  other value than that job.
* A job written whole after one that an abort ended was pushed after that abort, and takes the
  other value than the last frame written whole, or 0 when there was none since the reset.
* When a job and the one before it both end in an abort, the job takes the value after an
  abort if a CTRL.ABORT write or an error response was seen on the bus between the two pushes,
  and the other value than the job before it otherwise.

Until the report decides, the bits of a macroblock pass the macroblock bits check when they
equal those of either model run, and the bits of a complete frame are compared again with the
run that the report chose.

Variants and cases
------------------

=========================== ========= ================ ===================================================
Variant                     MAX_WIDTH READ_OUTSTANDING Cases
=========================== ========= ================ ===================================================
``top.basic``               7680      8                single, queue, content, wide
``top.narrow``              1920      2                crop, slices, narrow, hd, width_limit
``top.errors``              7680      4                ring_full, reset, bus_errors, decision, ports
``top.loop``                7680      8                ranks, mixed
``top.entropy``             7680      8                entropy
``top.slow``                7680      8                slow
``top.rate``                7680      8                rate
``top.perf``                7680      8                throughput
``top.targets``             7680      8                throughput, with the targets enforced
``top.coder``               7680      4                coder, slice_reset
``top.qp``                  7680      8                qp
``top.rate_accuracy``       7680      8                rate_accuracy
``top.cap``                 7680      8                cap
``top.mblimit``             7680      8                mblimit, with the limit enforced
``top.mblimit_events``      7680      8                mblimit_events, with the limit enforced
``top.mblimit_cap``         7680      8                mblimit_cap, with the limit enforced
``top.width_3840``          3840      3                crop, slices, queue, reset, width_3840
``top.outstanding_5``       5760      5                bus_errors, ring_full, crop, single, width_5760
``top.collide``             7680      4                collide, with the register collisions
                                                       (``+collisions``)
``top.write_hold``          7680      4                write_hold, with write responses held back for 200
                                                       to 12,000 cycles at a time (``+b_hold=200:12000``)
``top.write_order``         7680      4                write_order, with a ring that takes a write
                                                       address only once the first beat of its burst is
                                                       presented (``+aw_after_w``)
``top.write_stall``         7680      4                write_stall, requiring at least 768 words in the
                                                       output hold of alr_cabac (``+hold_words=768``)
``top.stop_points``         7680      4                stop_points
``top.narrow_rate``         7680      8                narrow_stop, narrow_random
``top.reset_transfer``      7680      8                reset_transfer
``top.abort_errors``        7680      8                abort_errors
``top.idr_abort``           7680      8                idr_abort
``top.narrow_rate_1920``    1920      2                narrow_stop, narrow_random
``top.reset_transfer_1920`` 1920      2                reset_transfer
``top.abort_errors_1920``   1920      2                abort_errors
``top.idr_abort_1920``      1920      2                idr_abort
``top.isolated_limit``      7680      4                isolated_limit
``top.isolated_held_1920``  1920      2                isolated_limit, with write responses held back for
                                                       200 to 4,000 cycles at a time (``+b_hold=200:4000``)
``top.isolated_reset``      7680      8                isolated_reset
``top.narrow_limit``        7680      8                narrow_limit
``top.narrow_limit_1920``   1920      2                narrow_limit
``top.flat_slices``         7680      4                flat_slices, with write responses held back for 100
                                                       to 3,000 cycles at a time (``+b_hold=100:3000``)
``top.force_cabac``         7680      8                force_cabac
``top.pcm_stop_points``     7680      4                pcm_stop_points
``lockstep.default_N``      7680      8                The lockstep case of seed N, 1 to 6, with
                                                       ``+force_changes`` at seed 6 (see
                                                       `Lockstep testbench`_)
``lockstep.narrow_N``       1920      2                The lockstep case of seed N, 7 to 10, with
                                                       ``+force_changes`` at seed 10
``lockstep.limit_cabac``    7680      8                lockstep_limit, with only the clock of alr_cabac
                                                       forced in the second copy (``+force_mask=100``)
``lockstep.limit_changes``  1920      2                lockstep_limit, with ``+force_changes``
=========================== ========= ================ ===================================================

=============== ======================================================================================
Case            Contents
=============== ======================================================================================
single          A 64x64 frame ending in an Intra 8x8 macroblock pushed alone, with ``o_irq`` awaited
                and no polling, then a frame with three consecutive blocks won by the fourth
                candidate, a 16x16 frame of one Intra 8x8 macroblock and a 48x16 frame ending in one,
                each also alone
queue           Seven refused pushes (odd width, stride below width, unaligned address, zero slice
                size, QP 52, chroma offset 13, a byte cap one byte below the floor), then seven
                jobs back to back with different sizes, strides above the width, lines crossing
                4 KB, chroma offsets of -12 and 12, LEVEL_IDC 40, and a push refused with four
                jobs allocated
content         Ramps, noise, edges, flat fields and lavfi sources at QP 12, 22, 27, 37 and 51, and
                ``uniform`` frame 30 at 64x64 and QP 27, whose stream has a carry through ten
                outstanding bits next to an emulation prevention byte
wide            Pushes of width 7696 and 7682 refused, a 7680x16 frame, then a 2048x32 frame with
                a 7680x24 frame of ``gaussian`` at QP 51 queued right behind it, in slices of 149
                macroblocks, and a 48x32 frame after that, then an abort after 500 macroblocks of
                a 7680x32 frame, followed by a 7680x32 frame of ``smptebars`` at QP 37
crop            64x1080 (1080-line cropping, 68 macroblock rows), 50x38, and 1920x8 at MAX_WIDTH
                1920
slices          One macroblock per slice, and slices of 3, 5 and 7 macroblocks, which end slices
                between the two macroblocks of an interlaced pair
narrow          Frames 16, 32 and 48 pixels wide with slices of 2 to 5 macroblocks, one of them
                alternating Intra 16x16 and Intra 8x8, and a 16x16 frame
hd              One 1920x1080 frame of ``testsrc2`` at QP 51
width_limit     Pushes of width 1936 and 1922 refused by a MAX_WIDTH 1920 build, then a 1920x16 frame
width_3840      Pushes of width 3856 and 3842 refused by a MAX_WIDTH 3840 build, then a 1920x32
                frame with two frames at the full width queued right behind it, 3840x32 of
                ``testsrc2`` at QP 22 in slices of 101 macroblocks and 3840x40 of ``hramp`` at QP
                12 in slices of 77 with strides of 3856 and 3904, and a 64x32 frame after them,
                then a reset after 300 macroblocks of a 3840x32 frame, followed by a 3840x32 frame
                of ``rgbtestsrc`` at QP 37
width_5760      Pushes of width 5776 and 5762 refused by a MAX_WIDTH 5760 build, then a 5758x18
                frame, padded on the right and at the bottom, with a 5760x24 frame of ``edges``
                at QP 27 in slices of 251 macroblocks queued right behind it, and a 96x48 frame
                after them, then an abort with five read bursts in flight in a 5760x32 frame,
                followed by a 5760x32 frame of ``diagonal`` at QP 22
ring_full       A 4 KB ring held full for 5,000 cycles, abort, a job that must encode correctly
                after it, a reset with read bursts in flight, and a job after the reset
reset           Reset in mid-traffic after 3,000 cycles, then a reset with write bursts in flight,
                each followed by jobs that must encode correctly
bus_errors      A read error on one macroblock row, a write error, and an abort with read bursts in
                flight, each followed by a clean job
ports           The register port check, then a frame with every unit clock forced on, frames
                with an EXOKAY read and an EXOKAY write response, a DECERR read and a DECERR
                write response each with a job behind, and resets with a read and with a write
                burst in flight, each followed by a read set up in the first cycle out of reset
throughput      The throughput frames (see `Throughput frames`_) with the queue kept full and the
                ring never full, a read latency of 280 to 300 cycles and no stalls
decision        An abort after 1, 7 and 14 macroblocks of a 16-macroblock frame have left the loop,
                and a reset after 2, 9 and 15, each while alr_fd is busy and each followed by a
                frame that must encode correctly
ranks           Four frames in which every candidate rank, first to fourth, wins blocks
mixed           Frames 112, 48 and 80 pixels wide of ``mbmix`` content at QP 37, in which every
                macroblock has the other type than the one before it, the last one with slices of
                3
entropy         Slices of one macroblock on textured, noise, mixed and flat content, slices of 5 and
                7 macroblocks whose terminate bins follow four regular bins at every alignment,
                and two frames padded with ``cabac_zero_word``
slow            One 1920x1080 frame of ``testsrc2`` at QP 51 with a read and write response
                latency of 1,000 to 2,000 cycles and stalls of up to 64 cycles on every channel
rate            Target-bits mode on ramps, noise, edges and ``mandelbrot``, each at three
                targets, an Intra 8x8 macroblock with a coded block pattern of 0 right after a QP
                change from adaptive quantization, and slices of one macroblock whose QP changes
                from slice to slice
coder           Noise at QP 12 to 22 in slices of 1, 2, 3, 5 and 7 macroblocks, whose slices end
                right after four regular bins at every alignment, ``edges`` at QP 51 in slices of
                one macroblock, a frame whose ``cabac_zero_word`` padding is split by the end of a
                4 KB ring, and one whose padding ends exactly at the ring end
slice_reset     Resets after 1, 13 and 31 macroblocks of 32-macroblock frames of one-macroblock
                slices, one of them with a second job queued, resets with three write bursts in
                flight on noise slices and at the end of a padded frame on a 4 KB ring, an abort
                after 9 macroblocks of one-macroblock slices under rate control, and an abort of
                noise slices with the ring held full, each followed by a frame that must encode
                correctly
qp              Frames of ``slopes`` 16 pixels wide in which every macroblock is Intra 8x8 with a
                coded block pattern of 0 while the row QP steps up, a 256x96 frame in which
                adaptive quantization changes the QP before 61 such macroblocks, slices of one
                macroblock with a QP change at every slice edge at chroma offsets of 0, -12 and
                12, and slices of one macroblock whose QP adaptive quantization holds at 0 to 6
rate_accuracy   Target-bits mode on every content of the model's target cases (ramps, noise,
                edges, ``mandelbrot``, ``testsrc2`` and ``smptebars``), each at three targets
cap             A 176x144 job at its push floor and the same job a byte below it (refused with
                PSLVERR and ERROR.PUSH_INVALID), noise reduced from its second row, the
                ``corner`` content at 16x4320 whose reduced macroblocks leave ``00 00 03``
                groups, a capped noise frame pushed right behind an uncapped one, slices of seven
                macroblocks and of one at the floor, and a cap that is not reached. Every capped
                frame is followed by another frame, whose start offset shows that nothing was
                written past the capped frame's reported size.
mblimit         Uniform and Gaussian noise at QP 0 and uniform noise at QP 12, converted in every
                macroblock, ``noisecells`` at QP 12 and at QP 18, 20 and 22 with a chroma QP offset
                of -12, where coded macroblocks have converted left and upper neighbours, noise at
                QP 18 close to the limit and not converted, converted first and last macroblocks of
                slices of 2 and 3, one-macroblock slices at QP 12 and, mixed, at QP 18, and frames
                one and two macroblocks wide, in which the macroblock below a converted one follows
                one or two macroblocks later
mblimit_events  Two frames with conversions on a 4 KB ring that the reader holds for 30,000 cycles
                and then drains slowly under write stalls, an abort of a converted frame with the
                ring held full, and a reset after 7 and an abort after 9 macroblocks of frames with
                conversions, each followed by a frame with conversions
mblimit_cap     Uniform noise at QP 12 converted until the byte cap reduces it, at the floor in one
                slice and 3,000 bytes above it in slices of seven, followed by an uncapped frame
collide         Reads and W1C writes of ERROR, IRQ_STATUS, STATUS, REPORT_INFO, REPORT_BYTES and
                RING_WRPTR placed one edge before, at and one edge after the register update of a
                read error (on the first read beat of a 16x16 frame alone), a write error, a frame
                report and the end of an abort, whose edge is found from the rise of ``o_irq``,
                then two frames that must encode correctly
write_hold      Frames, an abort and a write error while write responses are held back, then a
                reset with four write bursts waiting for their responses and a read set up in the
                first cycle after it, each followed by a frame that must encode correctly
write_order     Frames, and an abort, with a ring that takes a write address only once the first
                beat of its burst is presented
write_stall     The write channel stalled for 60,000 or 40,000 cycles from the statement, over
                uniform noise at QP 19 with macroblocks just below the macroblock limit, gaussian
                noise at QP 14 with ``testsrc2`` at QP 12, and uniform noise at QP 12 whose
                macroblocks are all converted to I_PCM
stop_points     54 aborts and 28 resets of 64x64 frames, each a fixed number of cycles (20 to
                11,000) after the push, most of them while macroblocks pass through the units,
                and two aborts of byte-capped 128x64 and 96x96 frames whose flush starts while
                alr_rc is busy (``abort rc=N``), each followed by a frame that must encode
                correctly
narrow_stop     A 2x144 frame under target-bits rate control (QP 25, QP range 12 to 24, 280 bits,
                adaptive quantization strength 2, one slice, pixels in ``narrow_stop``) with
                CLK_FORCE at 0, a read memory that answers one cycle after the address, write
                responses at once and a 4 KB ring. It must be reported and equal the model's
                stream, whose rate control needs the bit count of each macroblock before it
                starts the next one.
narrow_random   120 random frames one macroblock wide under target-bits rate control
                (``random_narrow`` with seed 5), with read latencies of 1 to 8 cycles, write
                response latencies of 0 to 4 and 10% stalls on every channel
reset_transfer  Transfers across a reset (see `Transfers across a reset`_), then a frame
abort_errors    Error responses in an abort (see `Error responses in an abort`_), then a frame
idr_abort       A 32x32 frame, a 32x32 job pushed with ARREADY held low and aborted before any of
                its source is read, and a 32x32 frame, which must carry the other
                ``idr_pic_id`` than the first. Then a frame cut by a read error with a job
                behind it, and a frame after them.
isolated_limit  Small frames whose macroblocks reach the coder one at a time behind read latencies
                of 200 to 400 cycles, converted to I_PCM at QP 0 and 12 in whole frames, slices
                of one macroblock and of one row, between flat frames at QP 37 and 51 in the same
                slice sizes, on a 4 KB ring that the reader holds for 20,000 cycles, then with
                the write channel stalled for 20,000 cycles
isolated_reset  Resets after 2 and 5 macroblocks and with two write bursts in flight, and aborts
                after 3 and 5 macroblocks, in frames of such isolated macroblocks converted in
                slices of one macroblock and of one row, an abort of a converted frame with the
                4 KB ring held full, and a reset 3,000 cycles after a push, each followed by a
                frame with conversions or a flat frame at QP 37 or 51
narrow_limit    Frames one macroblock wide under target-bits rate control: the ``narrow_stop``
                frame in one slice and in slices of one macroblock under write stalls, noise
                converted to I_PCM and flat frames at QP 37 and 51 in slices of one macroblock
                with isolated macroblocks and the write channel stalled for 20,000 cycles, a
                reset with two write bursts in flight, an abort after 4 macroblocks followed by
                the ``narrow_stop`` frame, and 30 random frames (``random_narrow`` with seed 17),
                all on a 4 KB ring
flat_slices     ``flat0``, ``flat128``, ``flat255`` and ``hramp`` at QP 37 and 51 in slices of
                one macroblock, of two and of one row, some under target-bits rate control,
                between frames converted to I_PCM, on a 4 KB ring read slowly by the host, with
                the reader held for 10,000 cycles, the write channel stalled for 15,000 cycles
                and a reset with a write burst in flight
force_cabac     CLK_FORCE.CABAC set through conversions in slices of one macroblock and of one
                row, flat frames at QP 37 and 51, a held ring, write stalls, the ``narrow_stop``
                frame in slices of one macroblock and a reset after 2 macroblocks. It is cleared
                before an abort after 3 macroblocks and before the end, because the quiet window
                that follows each requires every unit clock to stop.
pcm_stop_points 61 aborts and 26 resets 100 to 9,100 cycles after the push of frames of isolated
                macroblocks converted to I_PCM in slices of one macroblock and of one row, and of
                flat frames at QP 51, under write stalls, each followed by a converted frame or a
                flat frame at QP 37
lockstep_limit  The case of the ``lockstep.limit_*`` variants (see `Lockstep testbench`_):
                converted isolated macroblocks, slices of one macroblock and of one row, flat
                frames at QP 37 and 51, frames one macroblock wide under target-bits rate
                control, a held 4 KB ring, an abort with the ring full and a reset with two write
                bursts in flight
=============== ======================================================================================

In ``top.write_stall`` the testbench reads the pointers of the coder's output hold through the
cover module of the coder unit test (see Output hold full), counts the data items and bytes at
the coder's output, and prints both with the entries into the full states. In the last run the
hold filled to at most 1,041 of its 2,048 words (``make test``, ``top.write_stall``), and the
coder's 16,472 data items carried 17,062 bytes. Of the top-level variants run with this count
(basic, errors, coder, write_hold, write_order and write_stall), ``top.write_hold`` filled the
hold the most, to 1,187 words. Neither full state is reached at the top level. A mark or slice
item in the hold RAM takes one of the 4 entries of its side FIFO, so the RAM holds the data of
at most five macroblocks. Each leaves at most about 3,250 final bits in it (``MB_LIMIT_BITS``
and the segment that passes it), or 384 samples and a few bits for an I_PCM form, plus the
outstanding bits from earlier macroblocks that become final in it. Even at one byte per item,
five such macroblocks and four flag words come to about 2,039 words, so a full hold needs five
consecutive macroblocks at the limit held at once and a run of outstanding bits that no
top-level content builds. The full states are therefore covered only by ``cabac.hold_full``,
where the released runs of about 12,300 bits fill them.

On uniform noise one conversion spreads to the rest of its slice. The contexts after an I_PCM
macroblock are those from before it, except for the one of its ``mb_type`` bin, so every later
macroblock starts from the same unadapted contexts and passes the limit too. The mixed frames
therefore use ``noisecells``, with a chroma QP offset of -12 at QP 18 to 22 for its noise
macroblocks to pass the limit. Noise at QP 18 in slices of three stays below the limit (its
largest macroblock has 3,147 bits, printed by the prepare step of ``top.mblimit``). Every case of
the three mblimit variants is coded with deblocking disabled, so that the decoding check
compares every sample, those of I_PCM macroblocks included.

The 1080-line crop is covered twice: by the 64x1080 frame, which keeps the case short, and by
one 1920x1080 frame at QP 51, which takes about 1.3 million cycles. Every build codes frames
at its full width. The 1920 build codes the hd frame and frames one macroblock row high. The
3840, 5760 and 7680 builds code frames of one to three rows at their full width, one of them
cropped at the bottom in each build, queued right behind a narrower frame, so that the row
buffer and the top line change width between two frames in the pipeline. Their slices end
inside a row and between the two macroblocks of a pair. Each of these three builds is also
reset or aborted in a frame at its full width and then codes another one. The slow case runs
the same frame with latencies several times longer than the block is sized for, because
nothing in the design may depend on the clock rate.

Five NumPy patterns of ``gen_content.py`` were written for these cases:

* ``mbmix`` alternates a flat macroblock and one of vertical stripes 6 pixels wide, shifted from
  one macroblock row to the next, by macroblock address, so the two luma types alternate in
  raster order at QP 37 and, 256 pixels wide, at QP 22.
* ``blocks`` holds flat 8x8 blocks at three levels, which leave most macroblocks at QP 51
  without residual, so their last bins before ``end_of_slice_flag`` are regular.
* ``stripes`` alternates macroblock columns of diagonal stripes of two amplitudes, whose
  activity makes adaptive quantization change the QP from one macroblock to the next.
* ``slopes`` is constant down each column, with a horizontal slope of 1 and 3 levels per pixel in
  alternate macroblock columns, folded back at 32 and 224, and flat chroma. Below the first
  macroblock row, vertical Intra 8x8 prediction matches it except at the folds, so a frame coded
  with a QP field of 0 and a QP_MIN of 40 or more chooses Intra 8x8 in nearly every macroblock
  and quantizes every level below the first row to 0. The first macroblock of a row is centered
  on 128, so a frame one macroblock wide also has no residual in its first row.
* ``noisecells`` holds uniform noise in the macroblocks of one colour of a checkerboard and flat
  128 in the others, in all three planes, so a converted macroblock has coded macroblocks to
  its right and below.

The rate and rate_accuracy cases print each frame's size in bits as the ring received it,
its macroblock bits in the model and its target. The rate_accuracy targets are the model's
target cases in bits per macroblock times the frame's macroblocks (``smptebars`` takes its
macroblock bits in the model at fixed QP 22, 32 and 42), and no limit applies to the result.

In the qp case the block size is chosen with the lambda of the QP field (0), while every
macroblock is quantized at QP_MIN or above, so Intra 8x8 wins without residual. With a coded
block pattern of 0 no ``mb_qp_delta`` is sent, so the decoder keeps QP_pred while the encoder
has quantized with another QP. The target of 50 bits raises the row QP at the fifth and at the
seventh macroblock row.

A terminate bin after four regular bins is the case in which the four-bin coder can have a
whole group in flight when the slice ends. Which group boundaries the coder forms depends on
the bins, so the cases cover every alignment of the count. On noise the last bin before
``end_of_slice_flag`` is a bypass sign, so the coder case counts the regular channel alone.

The bin limit of the encoding rules forces ``cabac_zero_word`` padding on fine texture at low
QP. Flat content at QP 51 never pads, because its few bins per macroblock stay below the
limit's allowance per macroblock. The two ring-wrap frames depend on exact frame sizes, so a
change of the model's stream that moves them fails the prepare step rather than losing the
case.

The cases ``narrow_stop``, ``narrow_random``, ``reset_transfer``, ``abort_errors`` and
``idr_abort`` were run once, on 2026-12-22, with the testbench and case files of this tree on
the RTL of commit e15f861, from before the stage 3 clock of alr_cabac, the register port, the
error outputs of both AXI managers and the rule for ``idr_pic_id`` were changed, with
``TESTS='^top\.(narrow_rate|reset_transfer|abort_errors|idr_abort)(_1920)?$' JOBS=2``. All
eight variants stopped in cycle 22 at the first access phase of another completer, on the
assertion ``a_penable_with_psel`` of alr_regs. With ``+other_penable=0`` and
``+verilator+error+limit+100000`` added, each failed on both builds as follows:

=============== ==============================================================================
Case            Result on the RTL of e15f861
=============== ==============================================================================
narrow_stop     No progress for 400,000 cycles once 5 of its 9 macroblocks had left the loop,
                with no burst outstanding and no report
narrow_random   Run alone, 17 frames correct, then ``random5_17`` (10x186, QP 12) stopped in the
                same way
reset_transfer  No ``o_pready`` within 16 cycles for the five transfers set up before or during
                the reset, with 176 failures of ``a_zero_wait`` and ``a_push_waits``. The two
                transfers set up in the first cycle after the reset completed.
abort_errors    ERROR 0x00 and IRQ_STATUS 5 after ABORT_DONE (0x04 or 0x08 and 7 expected) for
                read errors after CTRL.ABORT, read errors after the first one and write errors
                after the first one. Write errors after CTRL.ABORT set their bit.
idr_abort       The frame after the abort was the model's stream with ``idr_pic_id`` 0 instead
                of 1, and the frame after the read error that with 1 instead of 0 (byte 26)
=============== ==============================================================================

In the same run the lockstep testbench, with its transfers to other completers turned off,
found the first difference of ``lockstep.default_1`` at ``o_awvalid`` in cycle 25,433, also
with ``+force_mask=100``, which differs in the clock of alr_cabac alone, and that of
``lockstep.narrow_7`` at ``o_awvalid`` in cycle 2,451. ``lockstep.default_2`` failed on a frame
after an abort with 1,167 bytes against the model's 1,168.

Measurements
------------

Every variant prints a throughput and a duty table for each case and for all cases together.
The figures come from nets of ``alr_top`` that the meter probes. The coder figures use only the
ports of ``alr_cabac``: the regular channel (``i_reg_valid``, ``o_reg_ready`` and the entries),
the bypass channel (``i_byp_valid``, ``o_byp_ready``), the output towards ``alr_nal``
(``o_out_valid``, ``i_out_ready``) and ``o_busy``. A cycle of the coder is one in which
``i_reg_valid``, ``i_byp_valid`` or ``o_busy`` is high, and it belongs to the frame of the last
``REG_SLICE_START`` entry.

=================== ================================================================================
Figure              Definition
=================== ================================================================================
Loop time           Cycles from the later of the previous luma record (``luma_info_valid``) and the
                    macroblock's own transfer into alr_fd (``fd_mb_valid`` and ``fd_mb_ready``) to
                    its luma record, less the slot-wait cycles in that interval. Every macroblock
                    counts, including the first of a frame, the first after the loop ran empty and
                    the last of a frame. The table gives the average and the maximum per frame,
                    with the address of the macroblock that took the maximum.
Loop empty          Cycles in which every macroblock that alr_fd took has left the loop. They are
                    not part of any loop time.
Slot wait           Cycles in which the loop holds a macroblock (``fd_mb_valid`` and
                    ``fd_mb_ready`` transfers ahead of ``luma_info_valid`` pulses) and waits for a
                    coefficient slot. That is the case when ``coef_luma_free`` is low for the slot
                    of the oldest one, or when it is low for the slot of another one while
                    ``unit_busy`` of alr_fd and alr_rec are both low. The second case is an empty
                    loop that holds back its macroblocks until their slots are free (see Fine
                    decision, Open macroblocks). A newer macroblock that waits for its slot while
                    an older one is in work does not count, because the loop is working.
Frame window        From the later of the frame's start (``start_valid`` and ``start_ready``) and
                    the previous report (``report_valid``) to its own report
End-to-end          Frame window divided by the frame's macroblocks
Bins per macroblock The model's bin count of the frame divided by its macroblocks
Bins per cycle      Regular, terminate and bypass bins of the frame on the two channels, divided by
                    the frame's coder cycles. Counting the busy cycles can only lower the figure,
                    so a met target is not overstated.
Bins per clocked    The same bins divided by the cycles in which the clock gate of alr_cabac was
cycle               enabled while it coded the frame
NAL stall           Coder cycles in which ``o_out_valid`` was high and ``i_out_ready`` low
SE starve           The other coder cycles, in which neither ``i_reg_valid`` nor ``i_byp_valid``
                    was high
Bound               ``entropy`` when the coder cycles cover at least 90% of the frame window,
                    otherwise ``pixel``. A frame one or two macroblocks wide is also named as bound
                    by the dependency chain, because every block of a macroblock reads the one
                    before it and no macroblock has a partner. Any other frame narrower than 256
                    pixels is named as bound by the read port, because its line bursts are shorter
                    than 16 beats.
Enable duty         Enabled cycles of alr_cd, alr_fd, alr_rec or alr_cabac in the frame window,
                    divided by the frame interval, which is the larger of the window and 64 cycles
                    per macroblock. The duty over the window alone is printed beside it.
Enabled cycles      Cycles in which any clock gate of the unit is on. Each unit has one clock input,
                    driven by its gate in ``alr_top`` (enable ``unit_busy``, ``clk_force`` or
                    ``flush``). A gate inside the unit can pass a clock edge only in a cycle in
                    which that gate is on, so the meter counts the cycles of the gate in
                    ``alr_top``. The duty of every gate of ``alr_top`` since the last reset is
                    printed after each duty table for information. It has no target, and with one
                    gate per unit no flop weighting applies.
Enabled per         Enabled cycles of alr_fd and of alr_rec, each counted for the macroblock that
macroblock          leaves the loop next, summed over the frame and divided by its macroblocks.
                    Unlike the frame window, this keeps the work of a frame with the frame when
                    the loop runs ahead of an entropy-bound frame before it.
=================== ================================================================================

Throughput frames
~~~~~~~~~~~~~~~~~

The throughput, loop and duty targets are taken over one fixed list of frames, the
``throughput`` case of ``top.perf`` and ``top.targets``. Every content below is coded at
256x32 (16 macroblocks wide, two rows) at each of the QPs 12, 22, 27, 37 and 51, in one slice
with deblocking disabled, which gives 80 frames and 2,560 macroblocks. The job of content
``c`` at QP ``q`` is named ``c_q``. The list was set before the figures of the probability-based
loop were taken. A content is never removed from it or coded at fewer QPs because of a figure,
and a content added later is coded at all five QPs.

============== ============ ================================================================
Content        Source       Luma
============== ============ ================================================================
``hramp``      NumPy        Horizontal ramp
``vramp``      NumPy        Vertical ramp
``diagonal``   NumPy        Diagonal ramp
``uniform``    NumPy        Uniform noise
``gaussian``   NumPy        Gaussian noise around 128
``edges``      NumPy        Random rectangles at five levels on a field of 16
``checker``    NumPy        Checkerboard of 2-pixel cells at 16 and 235
``flat0``      NumPy        Flat field at 0
``flat128``    NumPy        Flat field at 128
``flat255``    NumPy        Flat field at 255
``quadrants``  NumPy        Diagonal ramp, noise, checkerboard and flat quadrants
``mbmix``      NumPy        Flat and striped macroblocks in turn
``testsrc2``   lavfi
``smptebars``  lavfi
``mandelbrot`` lavfi
``rgbtestsrc`` lavfi
============== ============ ================================================================

In the model, ``mbmix`` alternates Intra 16x16 and Intra 8x8 from every macroblock to the
next at QP 12 to 37, and the prepare step requires it (``alternate:31``). At QP 51 the model
codes every macroblock of it as Intra 8x8. The alternating target is therefore taken over
``mbmix_12`` to ``mbmix_37``. The model sends every macroblock of ``uniform_12`` as I_PCM.

Frames narrower than 256 pixels are coded in the correctness tests only, where their figures
are printed with their bound.

Targets
~~~~~~~

Every variant prints a verdict for each target over all its frames, one line per target in the
form ``TARGET <key> met|missed <figure> <limit>``, followed by a description. A target that no
frame applies to is printed as missed, with the figure ``none``. The ``top.targets`` variant
(``+targets``) fails when a target is missed. It counts the misses as one failure and runs on to
its end, so a run whose only fault is the missed targets ends with ``TEST FAILED: 1 failures``.
In ``top.perf`` and ``top.targets`` the frames are the throughput frames, every one of them 256
pixels wide.

Each target is taken over all the frames it applies to: the loop time averaged over their
macroblocks, the bins per cycle as their bins over their coder cycles, and the duty as their
enabled cycles over their frame intervals.

================================= ========================= ======================= ===============
Target                            Key                       Frames                  Limit
================================= ========================= ======================= ===============
Average loop time                 ``loop_average``          256 pixels wide or more 64 cycles
Maximum loop time                 ``loop_max``              256 pixels wide or more 96 cycles
Average loop time of alternating  ``alternating``           256 pixels wide or      64 cycles
frames                                                      more, every macroblock
                                                            of the other type than
                                                            the one before it
CABAC bins per cycle              ``bins_qp22``             QP 22                   at least 3
Enable duty of alr_cd, alr_fd,    ``duty_cd_qp37``,         QP 37                   at most 70%
alr_rec and alr_cabac             ``duty_fd_qp37``,
                                  ``duty_rec_qp37``,
                                  ``duty_cabac_qp37``
Enabled cycles per macroblock of  ``enabled_fd_qp37``,      QP 37                   at most 44 each
alr_fd and of alr_rec             ``enabled_rec_qp37``
================================= ========================= ======================= ===============

The loop time leaves out the cycles in which the loop is empty, such as the wait for a
frame's first row, but it keeps the loading of a macroblock that arrives in an empty loop. In
the ``top.narrow`` variant, with READ_OUTSTANDING 2, the loop runs empty while each row is
fetched, and the first macroblock of every row counts from its transfer into alr_fd.

Known failures
~~~~~~~~~~~~~~

``dv/known_failures.txt`` lists the variants that may fail, one line each with its reason. A
listed variant still runs, and ``dv/bin/run_tests`` reports its failure as ``KNOWN`` without
failing ``make test``. A variant that measures targets is listed with the field ``targets=``
ahead of its reason. The field holds one ``KEY:FIGURE`` entry for each missed target, separated
by commas (``targets=loop_max:106,duty_cabac_qp37:75.5%``). A figure is a decimal number, with
``%`` where the ``TARGET`` line prints one. Such a variant is reported as ``KNOWN`` only when its
run meets all of these conditions:

* The build and the prepare step pass, and the simulation exits with 0 within its time limit.
* The keys printed as missed are exactly the listed ones.
* The figure of each missed target is no further from its limit than the listed figure. It is at
  most the listed figure when the description of its ``TARGET`` line ends in ``at most``, and at
  least the listed figure when it ends in ``at least``.
* The log contains no ``%Error`` or ``%Fatal`` line, and it contains the count of missed targets
  and ``TEST FAILED: 1 failures``.

Any other outcome fails ``make test``, including a pass, a newly missed target, a listed target
that is now met, and a figure further from its limit than listed. An entry without a figure, a
figure that does not parse in the list or in the log, and a ``TARGET`` line whose description
ends in neither ``at most`` nor ``at least`` also fail it. A variant listed without the field is
reported as ``KNOWN`` whatever makes it fail. ``dv/bin/mutants`` runs each row through
``dv/bin/run_tests``, so a fault that makes a listed variant miss another target, move a listed
one further from its limit, or fail in any other way, counts as killed.

The rule was run on 2026-12-22 with ``TESTS='^top\.targets$' dv/bin/run_tests dv/top/top``,
with the ``dv/bin/run_tests`` of this tree and ``top.targets`` listed as
``targets=loop_max:106,duty_cabac_qp37:75.5%``. On the RTL of commit 7935120, which still has
the front's output register, the table register of the context walk, the hold's RAM round trip
for data without a verdict and no join of segments without addends, the variant missed ``loop_max`` (106) and ``duty_cabac_qp37`` (76.8%), and the run
printed ``FAIL top.targets duty_cabac_qp37 at 76.8% is further from its limit of 70% than the
listed 75.5%`` and exited with 1. On the present RTL it missed the same two targets at 106 and
75.5%, printed ``KNOWN top.targets missed duty_cabac_qp37 75.5% (listed 75.5%), loop_max 106
(listed 106)`` and exited with 0. An earlier run of the rule, with the duty listed at 76.8%,
failed in the same way on the RTL of commit f1b2d1a (79.6%). On the RTL
of f1b2d1a, scratch copies of the list gave ``KNOWN`` with the duty listed at 80.0%, and
``FAIL`` with ``listed figure eighty of duty_cabac_qp37 does not parse`` and with ``targets=
lists loop_max without a figure``. Before the rule compared figures, a run on the RTL of
commit e15f861, from before stage 3 got its clock from its own work, missed ``loop_max`` (106)
and ``duty_cabac_qp37`` (76.0%). On a scratch copy with the bins-per-cycle target raised from 3
to 4 (3.66 measured), the variant also missed ``bins_qp22``, and the run reported ``FAIL
top.targets missed targets not listed: bins_qp22`` and ``0 passed, 1 failed`` and exited with an
error.

Power
~~~~~

At the end of every case, once every job has been reported, the host waits for STATUS.BUSY to
clear and then stays off the register port for 10,000 cycles. It does the same after every
abort, once the aborted jobs are reported, after every bus error, once the jobs it ended are
reported, and after every reset in mid-traffic, once the first accesses after it are done.
Throughout that window the meter asserts that ``unit_busy`` and every clock-gate enable are 0,
that no gated clock has an edge, and that the outputs of every unit outside alr_regs (the
handshakes between units, the ring write pointer, the idle and busy flags and the AXI outputs)
hold their values. With the gated clocks stopped, no register outside alr_regs can change.

Lockstep testbench
------------------

The testbench ``tb_lockstep`` in ``dv/top/lockstep/`` checks the rule of CLK_FORCE that the
register changes nothing seen at the ports. It holds two copies of ``alr_top`` on one clock and
one reset. The APB task layer and the two AXI memories of the top-level testbench serve the
first copy (``u_gated``), and the second copy (``u_forced``) is driven from the same signals.
The data of a CLK_FORCE write is the only input that differs. The forced copy receives it with
the ten field bits inverted, so the 0 that the host writes after every reset is 0x3FF there.
Because a CLK_FORCE write is answered the same whatever its data, both copies are compared
from the first cycle after every reset, configuration included.

In every cycle in which ``i_rst_n`` is high, every output of one copy must equal that of the
other. The address and length of a read or write burst and the write data, strobes and
``o_wlast`` are compared only while their VALID is high, because they have no meaning otherwise
and some of them start from random register contents. ``o_prdata`` of a CLK_FORCE read is left
out, and the testbench checks instead that the gated copy returns the value written and the
forced copy its inverse. The first difference ends the run. It is printed with its cycle,
counted from the start and from the end of the last reset, and with both values of every output
that differs in it.

The host of the first copy is a reduced form of the `Host loop`_. The prepare step draws a
case from the seed of the variant, in the format of `Case files`_, and prepares it like the
top-level cases, so that the model writes the stream of every frame. Every frame reported
complete is compared with that stream bit for bit, and the bytes written before an abort with
the start of the model's streams, each for the ``idr_pic_id`` that the reports decide as in
`Case files`_. The streams are not decoded with ffmpeg. Transfers to other completers are
driven between the host's own as in the `Host loop`_. A report must have the status of its
cause, and within one abort the complete, started and cancelled frames report in that order.
Each case contains:

* random read latencies, write response latencies, stall percentages and stall lengths on all
  five AXI channels, and a ring reader that moves RING_RDPTR in random steps,
* three frames one macroblock wide and one two macroblocks wide under target-bits rate
  control, one two macroblocks wide at fixed QP and two to four of random size, each with a
  random slice size, QP, rate-control setting, deblocking choice and content,
* a 4 KB ring that two large frames fill, ended either by an abort once the writer has waited
  for space or by a reader that resumes after several thousand cycles,
* an abort once one or two read bursts are in flight,
* a read error response on one macroblock row of a frame and a write error response on the
  next write burst, each with a frame behind it,
* a reset of both copies and of the memories with a read or write burst in flight or after a
  random number of cycles, followed by more frames.

The order of the ring, abort and error steps follows the seed, and the reset comes last. The
run fails when the host sees no progress for 200,000 cycles (no push, report, ring pointer move
or checked frame) and after 4 million cycles in all.

Each variant gives its seed as ``+verilator+seed+N``, which comes after and so overrides the
``SEED`` of the make command. The seed therefore fixes the case, the random register contents at
the start and the bus stalls. With ``+force_changes`` the host writes a random CLK_FORCE value in
about one round of its loop in 32, inverted in the forced copy as always. ``+force_mask=HEX``
names the bits that differ between the copies (3FF by default). A mask of 0 runs both copies
alike, and 2FF keeps the clock of alr_cabac the same in both.

With ``+case=NAME`` the prepare step takes the top-level case file of that name instead of
drawing one, together with its pixel files. Only the statements of the reduced host can be used
there (no ``abort mb``, ``abort rc``, ``reset mb``, ``write_stall`` or ``clk_force``).

Loop schedule test
------------------

The ``schedule`` variant of the loop unit test (``dv/unit/loop``) runs ``alr_fd`` and
``alr_rec`` on the frames of ``cases_schedule.txt``, first each group of frames alone from a
flush without stalls, then all frames in one stream with stalls, a flush and a reset. Its
checks use only the ports between the two units and the model's traces.

The model traces the fine-decision cost of every candidate (field ``cost[b][r]`` of the
macroblock trace). To make a chosen rank win, the prepare step reorders the candidates of a
block in the descriptor: the winner moves to that rank, the candidates before it are sorted
by falling cost and those after it keep their order. The set of candidates, and with it every
cost, the decided mode and the reconstruction, stays as the model has it. A block whose lowest
cost is shared is left alone, because the tie would go to the earlier candidate. A case names
the rank (``winner``), the macroblocks (``mbs``) and the number of blocks it needs reordered
(``forced``), and the prepare step fails when fewer can be.

============================ ===================================================================
Check                        Rule
============================ ===================================================================
Runs                         A run of an Intra 8x8 block enters ``alr_rec`` only for candidate 0
                             and for a candidate whose model cost is lower than that of every
                             earlier candidate, once each and in rank order. At the commit
                             report candidate 0 and the winner have entered. A cheaper candidate
                             between them may be left out when a still cheaper one replaced it
                             before it could be sent.
Reads                        A run enters ``alr_rec`` only after the commit reports of the blocks
                             its prediction reads (own blocks, and the left macroblock's blocks 1
                             and 3 where A is available).
Issue order                  In a frame of Intra 8x8 macroblocks at least three wide, block 0 of
                             every macroblock enters ``alr_rec`` before the commit report of
                             block 3 of the macroblock before it.
Budget                       The figure of a frame's ``budget`` row is at most the cycles given
                             with it, which are those of Fine decision, Budget.
============================ ===================================================================

A macroblock's loop time is counted from the later of its transfer into ``alr_fd`` and the
previous luma record to its own record, as at the top level. The setup of a block is taken as
its first run less the 5 cycles of a in Fine decision, Budget. A row is measured over the
macroblocks named by ``mbs`` (all by default) as follows:

============== ==================================================================================
Row            Measured
============== ==================================================================================
``trip``       Largest interval between the first runs of blocks b and b + 1 of one Intra 8x8
               macroblock, in a frame one macroblock wide, where block b + 1 waits only for b
``alone``      From the setup of block 0 of an Intra 8x8 macroblock to the commit report of its
               block 3, in a frame one macroblock wide
``first``      Loop time of the first macroblock after the loop ran empty, which counts from its
               transfer into ``alr_fd``
``last``       Loop time of the last macroblock of the group, which has no partner
``interlace``  Average loop time, leaving out the first and the last macroblock of the group, and
               the average of every macroblock that ends a row, a slice or a frame with the one
               after it, whichever is larger. The two open macroblocks share their round trips,
               so their records can bunch, and the longest single loop time is printed beside it.
``next0``      From the commit report of block 3 of the macroblock before an Intra 16x16
               macroblock to the report of its quadrant 1, when an Intra 8x8 macroblock follows
``next16``     The same to the report of quadrant 3, when an Intra 16x16 macroblock follows
``pair``       Loop time of an Intra 16x16 macroblock plus that of the Intra 8x8 macroblock after
               it, leaving out the first macroblock of the group
============== ==================================================================================

A frame marked ``run=chain`` follows the frame before it without a flush, so the last
macroblock of the first can pair with the first of the next. The flush and the reset of the
stream pass are placed after a run of a later candidate was taken, within 8 cycles
(``+flush_at`` and ``+reset_at`` name the frame and macroblock). With ``+trace_runs`` the test
prints every run, decision and commit report with its cycle and macroblock.

Coder unit test
---------------

The coder unit test (``dv/unit/cabac``) runs ``alr_cabac`` behind a clock gate enabled by its
own ``o_busy``, as in the top level. The C coder ``cabac_ref.c`` writes the bin trace and the
expected bytes, marks, bit counts and verdicts of every slice, and the testbench compares every
item, bit count and verdict with them. It sends the bins of a macroblock that ``alr_se`` would
await (above ``MB_LIMIT_SAFE`` or behind a long outstanding run) and then waits for its
verdict, and it sends an aborted macroblock until its abort verdict and then its I_PCM form.

The slices of a trace are numbered from 0. Slices 2 and 5 hold directed outstanding runs, one
ended by a carry and one without. While a run grows, the C coder never takes a bin that puts no
bit and leaves the midpoint outside the coding interval, because no carry could end the run
after it. Slices 3 and 7 are cut by a flush and by a reset. Slices 8 and 9 build runs of about
8,700 and 17,500 bits that become final in a macroblock then sent again as I_PCM. The other
slices hold random macroblocks, with an I_PCM macroblock first, last, in the middle or alone.
Besides its stall percentage, the output stops for 300 cycles in about one cycle in 1,000.

=============== ==== ====== ============= ==========================================================
Variant         Seed Slices Output stall  Purpose
=============== ==== ====== ============= ==========================================================
``stall``       1    12     30%           All slice kinds with a busy output
``stream``      2    16     none          Bins at the coder's own rate
``slow``        3    10     75%           A mostly stalled output
``nobypass``    4    10     30%           No bypass bins, so the bypass channel stays idle
``short``       106  2      none          No bypass bins. The last segment of a slice enters stage 3
                                          with nothing behind it
``hold_full``   7    6      20%           The output hold full of committed words, and full with
                                          words not committed (``+hold_full``, see below)
``pause``       8    12     none          Both channels stop after each macroblock that is neither
                                          withdrawn nor awaited (``+pause=100``, see below)
``hold_stall``  9    12     75%           The output hold full under a mostly stalled output
                                          (``+hold_full``)
``hold_pause``  10   12     40%           The output hold full with both channels stopping after
                                          macroblocks (``+hold_full +pause=100``)
``slices_many`` 11   40     50%           Many short slices, with I_PCM macroblocks alone in their
                                          slice
=============== ==== ====== ============= ==========================================================

With ``+pause=P`` the testbench picks, with probability P%, macroblocks that are neither
withdrawn nor awaited and are followed by another of their slice. After the last bins of such a
macroblock both channels send nothing more until its bit count and its mark are out. Only the
cycles in which ``i_out_ready`` is high and ``o_out_valid`` is low are counted, and the variant
fails when 64 of them pass first. In the last run of the coder unit test (``cabac.pause``) its
20 pauses took at most 20 such cycles.

Output hold full
~~~~~~~~~~~~~~~~

The output hold writes an item into its RAM only behind an item of a macroblock without a
verdict, and every mark or slice item in the RAM takes one of the 4 entries of the side FIFO
(Entropy coder, Output hold). A full RAM therefore holds the data of at most five macroblocks.
A macroblock of 3,100 bits fills about 350 words in this test, so only an outstanding run
that becomes final can fill the 2,048 words. With ``+hold_full`` the C coder builds slices 1
and 4 for this. Four macroblocks build a run of about 12,300 outstanding bits, and the fifth
releases it and codes 3,100 bits of its own (about 1,110 words). Two macroblocks of 3,100 bits
follow. The trace marks the fifth macroblock, and before it the testbench waits until the
output has been empty for 64 cycles, so that the first word of the RAM is that macroblock's. It
then holds ``i_out_ready`` low until ``o_busy`` has been low for 64 cycles, and releases it.

In slice 1, a macroblock with a run of 3,300 bits and no final bits is then aborted by its size,
and the 384 samples of its I_PCM form, which is committed from its start, fill the hold. In
slice 4, two more macroblocks of 3,100 bits follow, and the hold fills while the first of them
has no verdict. The module ``tb_cabac_hold_cover`` is bound into ``alr_cabac_hold`` and counts
the entries into two states of its pointers: all 2,048 words in use and committed
(``write_addr_r - read_addr_r`` is 2,048 and ``commit_addr_r`` equals ``write_addr_r``), and all
in use with some not committed. The variant fails when either count is 0. In the last run
(``cabac.hold_full``) the output was held for 3,632 cycles in slice 1 and the hold ended with
2,048 committed words, and for 3,154 cycles in slice 4, where it ended with 1,788 of its 2,048
words committed. On a copy of the tree with the hold of the earlier pointers, one bit narrower,
the variant stopped at the watchdog (3,000,000 cycles) with one of its five complete slices out.

Head register of the front
~~~~~~~~~~~~~~~~~~~~~~~~~~

The module ``tb_cabac_front_cover`` is bound into ``alr_cabac_front`` and counts the cycles of
each step of the head register, and the entries into a full regular FIFO. The fill of the FIFO
is read from ``alr_cabac``, where the FIFO is placed beside the front. With ``+front_cover`` a
variant fails when any count is 0, except the counts it names with ``+front_skip_NAME``. Every
variant sets ``+front_cover``. Only ``stall`` and ``short`` name one count
(``+front_skip_head_offer_load``), because with their seeds the head never finishes in the cycle
in which a group is offered to an empty FIFO.

==================== ======================================================== ==============
Count                Step                                                     Lowest count
==================== ======================================================== ==============
``offer_finished``   Head empty, the offered group used whole in its own      2 (``short``)
                     cycle
``offer_kept_part``  Head empty, the offered group used in part and the rest  1 (``short``)
                     kept in the head
``offer_kept_whole`` Head empty, a bin in lane 0 of the offered group and     1 (``short``)
                     stage 1 not ready, so the group is kept whole
``head_fifo_load``   Head group finished and the FIFO head loaded             1,512
                                                                              (``nobypass``)
``head_offer_load``  Head group finished with the FIFO empty, and the         1 (``stream``,
                     offered group loaded                                     ``slow``)
``head_emptied``     Head group finished with nothing to load                 1 (``short``)
``head_shifted``     Head group used in part and shifted                      470 (``short``)
``token_head``       Slice start, slice end or I_PCM token taken from lane 0  771 (``short``)
                     of the head
``token_offer``      The same from lane 0 of an offered group                 1 (``short``)
``fifo_full``        Regular FIFO full (``REG_FIFO_DEPTH`` - 1 groups) while  221 (``short``)
                     the head holds a group
==================== ======================================================== ==============

The lowest count is taken over the variants that require it, in the last run of the coder unit
test. A group whose lane 0 holds a token that the coder cannot yet take is also kept whole, but
it is not counted as ``offer_kept_whole``.

Cover points
------------

The table lists every case that the requirements and the design review name, with the test
that covers it. Unit tests are named by their folder in ``dv/unit/``.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Cover point
     - Test
     - Measured or checked
   * - RTL stream equal to the model bit for bit
     - every top-level case
     - Stream check of every complete frame
   * - ffmpeg decodes to the model's reconstruction with deblocking disabled, and without error
       with it enabled
     - every top-level case, ``model_ffmpeg``
     - Decoding check
   * - Content from lavfi sources and NumPy at QP 12, 22, 27, 37 and 51
     - ``top.basic`` (content), ``model_ffmpeg``
     - Stream and decoding checks
   * - Padding with ``cabac_zero_word``, split by the ring end and ending at it
     - ``top.entropy`` (entropy), ``top.basic`` (queue, content), ``top.errors`` (ring_full),
       ``top.coder`` (coder)
     - Requirements ``zero_words``, ``wrap_in_padding`` and ``wrap_after_padding``, the stream
       and report checks
   * - Average loop time at most 64 and maximum at most 96 cycles per macroblock, and at most 64
       on a frame alternating Intra 16x16 and Intra 8x8
     - ``top.targets``, ``top.perf`` (table)
     - Loop time table and targets
   * - CABAC at least 3 bins per cycle at QP 22
     - ``top.targets``, ``top.perf`` (table)
     - Bins per cycle of the QP 22 frames, with NAL stall and SE starve beside it
   * - No register outside alr_regs changes for 10,000 cycles after the queue drains, after an
       abort, after a bus error and after a reset in mid-traffic
     - every top-level case, ``top.errors`` for the abort, bus-error and reset windows
     - Power check
   * - Enable duty of CD, FD, transform and CABAC per QP, at most 70% at QP 37, and at most 44
       enabled cycles per macroblock of alr_fd and alr_rec at QP 37
     - ``top.targets``, all variants (table)
     - Duty table and enabled cycles per macroblock
   * - A clock rate that is not the design's (latencies of 1,000 to 2,000 cycles, long stalls)
     - ``top.slow``
     - Stream, decoding and report checks on a 1920x1080 frame
   * - Each candidate rank, first to fourth, winning
     - ``top.loop`` (ranks)
     - Requirement ``ranks`` and the stream check
   * - Terminate bin with a group of four regular bins before it, slices of one macroblock
     - ``top.entropy`` (entropy), ``top.coder`` (coder)
     - Requirements ``terminate`` and ``dense_end`` and the stream check
   * - CLK_FORCE changes nothing at the ports, in every cycle from reset, through aborts, bus
       errors and a reset in mid-traffic
     - ``lockstep.*``
     - Port comparison of the two copies
   * - Abort and reset while fine decision is busy, early, halfway and late in a frame
     - ``top.errors`` (decision)
     - Abort and reset checks, the frame after each, the first access after each reset
   * - Rate control at three targets, a QP change before an Intra 8x8 macroblock with a coded
       block pattern of 0, and QP changes across the edge of a one-macroblock slice
     - ``top.rate``, ``top.qp`` (qp)
     - Requirements ``i8_cbp0`` and ``slice_qp``, the stream check and the frame size printed
       against the target
   * - A frame in which every Intra 8x8 macroblock has a coded block pattern of 0, some after a
       QP change, and a QP change at every edge of one-macroblock slices
     - ``top.qp`` (qp)
     - Requirements ``i8_cbp0_all`` and ``slice_qp`` and the stream check
   * - Frame bits against the target on every content of the model's target cases
     - ``top.rate_accuracy`` (rate_accuracy)
     - Frame size printed against the target, stream check
   * - Bits of every macroblock to rate control equal to the model's
     - every top-level case
     - Macroblock bits check
   * - At most 3,200 bits in every macroblock through conversion to I_PCM, at the first and
       the last macroblock of a slice, in one-macroblock slices, in frames one and two
       macroblocks wide, under ring back-pressure, across a reset and an abort, and with a
       byte cap
     - ``top.mblimit``, ``top.mblimit_events``, ``top.mblimit_cap``
     - Macroblock bits check, the model's report checked in the prepare
       step, requirements ``pcm`` to ``pcm_top``, stream and decoding checks
   * - MAX_WIDTH 1920, 3840, 5760 and 7680
     - ``top.narrow`` (1920), ``top.width_3840`` (3840), ``top.outstanding_5`` (5760), the
       other variants (7680)
     - All checks, and in the 1920 and 7680 builds a frame of the full width and a push above
       it (width_limit, wide). The widest frame in the 3840 and 5760 builds is 1920 pixels
       (crop), so their full width and their width limit are not exercised.
   * - READ_OUTSTANDING 2 to 5 and 8
     - ``top.narrow`` (2), ``top.width_3840`` (3), ``top.errors`` (4), ``top.outstanding_5``
       (5), ``top.basic`` and ``top.perf`` (8)
     - All checks
   * - 1080-line cropping
     - ``top.narrow`` (crop, hd)
     - 64x1080 and 1920x1080 frames, stream and decoding checks
   * - Slice edge in the middle of a macroblock pair, one macroblock per slice
     - ``top.narrow`` (slices), ``top.basic`` (queue), ``top.loop`` (mixed), ``top.entropy``
       (entropy)
     - Stream check
   * - Carry through a long outstanding run next to emulation prevention bytes
     - ``top.basic`` (content, job ``carry``), ``cabac`` for runs of any length
     - Requirement ``carry:10`` and the stream check
   * - Output hold of alr_cabac with all 2,048 words in use, all committed and some not
       committed, then the output resumed
     - ``cabac.hold_full``, ``top.write_stall`` for the fill reachable at the top level
     - Counts of ``tb_cabac_hold_cover``, byte and mark checks against the C coder, stream and
       decoding checks
   * - Every step of the head register of the regular front, and the regular FIFO full behind
       it
     - every ``cabac`` variant
     - Counts of ``tb_cabac_front_cover`` (``+front_cover``)
   * - Fourth candidate winning on consecutive blocks
     - ``top.basic`` (single, job ``fourth``)
     - Requirement ``fourth:3`` and the stream check
   * - Full output ring for thousands of cycles, then abort and reset with bursts in flight
     - ``top.errors`` (ring_full)
     - Abort check, partial frame prefix, the job after the abort and the job after the reset
   * - Reset alone in mid-traffic and an access in the first cycle after it
     - ``top.errors`` (reset), and the reset at the start of every case
     - Reset check
   * - Reset and abort in the middle of a frame of one-macroblock slices, then a clean frame
     - ``top.coder`` (slice_reset)
     - Reset and abort checks, stream check of the frame after each
   * - Read and write errors
     - ``top.errors`` (bus_errors), ``regs``, ``fetch.ro8``, ``fetch.ro4``, ``fetch.ro2``,
       ``nal.stall``, ``nal.bursty``
     - Abort and error checks
   * - Read and write error responses during an abort, started by CTRL.ABORT or by the first
       error of the frame
     - ``top.abort_errors``, ``top.abort_errors_1920``
     - ERROR, IRQ_STATUS and the report after ABORT_DONE
   * - A register transfer left on the bus through a reset of the block alone, with its setup
       phase before the reset, in its last cycle and in the first cycle after it
     - ``top.reset_transfer``, ``top.reset_transfer_1920``
     - Cycle, PSLVERR and read data of the response, registers after it
   * - Transfers to other completers, with PENABLE high and PSEL low, between the block's own
     - every top-level and lockstep case, ``top.reset_transfer`` for long access phases
     - No ``o_pready`` or ``o_pslverr`` outside the block's transfers, assertions of alr_regs
   * - ``idr_pic_id`` of a frame written whole after a job that an abort cancelled or ended
     - ``top.idr_abort``, ``top.idr_abort_1920``, every top-level and lockstep case with jobs
       after an abort or a bus error
     - Stream check with the value that the reports decide
   * - Frames one macroblock wide under target-bits rate control, in which the coder must
       finish each macroblock before the next one's bins arrive
     - ``top.narrow_rate``, ``top.narrow_rate_1920`` (narrow_stop, narrow_random),
       ``lockstep.*``
     - Report, stream and decoding checks and the host's progress limit
   * - Back-pressure, random stalls, random initial state, assertions on
     - every top-level case
     - Memory model knobs, ``+verilator+rand+reset+2``
   * - Review 1: top-line corner registers
     - ``cd``, ``loop``, ``chroma``, every top-level case with ramps
     - Stream check, read-after-overwrite assertion of alr_nbr
   * - Review 2: frames one, two and three macroblocks wide
     - ``top.narrow`` (narrow), ``loop``, the ``fd_sched`` and ``fd_sched_age`` proofs
     - Stream check, watchdog, ``a_loop_mb_bound``, the bound tasks and the completion bound
       of Fine decision, Assertions and proof
   * - Review 3: last macroblock Intra 8x8 with nothing queued, in frames of 1, 3 and 16
       macroblocks
     - ``top.basic`` (single)
     - ``o_irq`` rises, report read
   * - Review 4: loop time measured on the pixel pipeline
     - ``top.perf``
     - Throughput table with slot wait, end-to-end and bound
   * - Review 5: alternating types and the fourth candidate winning
     - ``top.perf`` (``mbmix_12`` to ``mbmix_37``), ``top.loop`` (mixed), ``top.basic``
       (single, job ``fourth``), ``loop.schedule``
     - Loop time of those frames, budget rows of the loop test
   * - Review 6: slot waits on textured content at QP 22
     - ``top.perf`` (``testsrc2_22``, ``gaussian_22``, ``checker_22``)
     - Slot-wait column
   * - Review 18: round trip of a block with each winning rank, an unpaired Intra 8x8
       macroblock with the fourth candidate winning every block, alternating types
     - ``loop.schedule``, ``top.targets``
     - Budget rows of the loop test against the figures of Fine decision, Budget, and the loop
       targets
   * - Probability-based reconstruction: candidate 0 and every later candidate that is cheaper
       than all before it enter alr_rec, and no other, with a flush and a reset while a later
       candidate is in flight
     - ``loop.schedule``
     - Run monitor against the model's costs, stream pass with stalls
   * - Review 19: k.0 issued before (k-1).3 commits on a frame of Intra 8x8 macroblocks
     - ``loop.schedule``
     - Block 0 of every macroblock enters alr_rec before the commit report of block 3 of the
       macroblock before it
   * - Review 21: duty of a unit counts the cycles in which any of its gates is on
     - ``top.targets``, ``top.perf``
     - Duty table and gate duty line
   * - Review 22: named throughput frames
     - ``top.perf``, ``top.targets`` (throughput)
     - Throughput and duty tables over the list of Throughput frames
   * - Review 7: four-bin coder timing
     - ``make synth SYN_UNIT=cabac``
     - Worst slack at the slow corner
   * - Review 9: cap floor at push
     - ``top.cap``, ``model_ffmpeg.cap``
     - A push at the floor accepted and one a byte below refused
   * - Byte cap: frame size, reduced form, status, stickiness and the decision from the counts
     - ``top.cap``, ``model_ffmpeg.cap``
     - Stream, decoding, report and byte cap checks, and in the model variant a second
       implementation of the counts and of the decision
   * - Review 10: narrow frames bound by the read port
     - ``fetch``
     - Throughput table names frames below 256 pixels
   * - Review 11: change of frame width
     - ``top.basic`` (queue), ``fetch``
     - Back-to-back jobs of different widths, stream check
   * - Review 15: a bus error aborts and every job gets one report
     - ``top.errors`` (bus_errors), ``regs``
     - Abort check
   * - Review 16: reports held until popped
     - ``regs``
     - Report retention
   * - Requests that meet on one register, job slot or resource
     - ``regs``
     - Outcome of each pair in the interface specification

Not yet covered
~~~~~~~~~~~~~~~

* The counts ``A``, ``T`` and ``E`` that ``alr_nal`` sends to ``alr_rc`` are not visible at the
  ports of ``alr_top``, so the testbench does not compare them with the model's ``cap_f.txt``.
* The review 8 assertion that ``alr_rc`` never waits for a count in steady state is not
  exercised by any passing case.
* Only ``top.mblimit``, ``top.mblimit_events`` and ``top.mblimit_cap`` apply the macroblock
  size limit of High profile (review 13) in the testbench. The other variants compare the bits
  of every macroblock with the model and rely on the prepare step, which fails on a macroblock
  of the model above 3,200 bits.
* The verdicts of alr_cabac towards alr_se are not compared with the model's counts as decided,
  so the cycle of an abort and the withdrawn bits are checked only through their effect on the
  stream and on the bits of the final macroblock.
* No top-level frame has the fourth candidate winning every block (review 5). The longest run
  found in the generated content, with the last macroblock Intra 8x8, is three blocks.
* Every Intra 8x8 macroblock has a coded block pattern of 0 only in frames one macroblock
  wide (``top.qp``), where the QP changes with the row QP and not with adaptive quantization.
  In wider frames of ``slopes`` the first macroblock row carries residual.
* The coding efficiency against the exhaustive search is measured by ``model_ffmpeg.efficiency``
  on the model only, which the RTL matches bit for bit, and not on RTL output.
* Line and branch coverage and the formal and mutant runs are outside this testbench.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job under ``dv/formal`` except those in an ``open``
folder, four at a time, through ``dv/bin/run_formal``. A job passes only when every task ends in
PASS, so an undecided proof, a time-out or a missing file fails the target. The jobs of each unit
are described with the unit (entropy coder, Fine decision, Fetch).

Coder miter
~~~~~~~~~~~

The first proof of the requirements is that the four-bin coder (stages 1 to 3 of ``alr_cabac``)
writes the same slice data as a coder of one bin per cycle on the same slice of 12 bins, for
every mix of regular, bypass and terminate bins. This proof is not met. The statement is split
into the parts below, and the table gives the state of each.

.. list-table::
   :header-rows: 1
   :widths: 6 50 28 16

   * - Part
     - Statement
     - Jobs
     - State
   * - a
     - Stages 1 and 2 equal the one-bin procedure of the standard bin by bin, for any bins and
       any stalls: contexts, LPS flags, candidates and path of every group, and the range, shift
       and LPS range of every result
     - ``cabac_hpc/cabac_hpc_contexts``, ``cabac_hpc/cabac_hpc_update``
     - proved, in ``make formal``
   * - a
     - Stage 3 keeps the bin order, passes every slice token in its place between the bins with
       its kind and fields, and updates low and the chunk as the bin-serial update of the
       standard
     - ``cabac_merge``, ``cabac_low``, ``cabac_low_tree``, ``cabac_low_serial``,
       ``cabac_low_place``, ``cabac_low_run``, ``cabac_low_product``
     - proved, in ``make formal``
   * - b
     - The stream taken as a binary number, extended by the chunk of every bin of the bin-serial
       update, holds the bits of the standard's encoder on the same bins, and the chunk of every
       bin keeps to the rules that ``cabac_stream_segment`` assumes
     - ``cabac_std_stream``
     - proved, in ``make formal``
   * - b
     - The same stream, extended by the chunk of every segment of up to four regular or terminate
       bins and up to eight bypass bins, equals it extended bin by bin, and the chunks of the
       segments keep to the rules that ``cabac_emit_stream`` assumes
     - ``cabac_stream_segment``
     - proved, in ``make formal``
   * - b
     - The head, the run of 1s and the bits given by the emit stage, fed with any chunks that
       keep to those rules, are the pending and final bits of the stream, with the value of every
       bit
     - ``cabac_emit_stream``
     - proved, in ``make formal``
   * - b
     - The packer places every descriptor bit in the bytes
     - ``cabac_pack_bit``
     - proved, in ``make formal``
   * - c
     - The FIFO of ``alr_cabac`` passes every entry once, unchanged and in order
     - ``cabac_join/fifo_2``, ``fifo_4``, ``fifo_8``, ``fifo_16``
     - proved, in ``make formal``
   * - c
     - From the two channels to the merge, the regular bins and slice tokens of a slice of up to
       12 bins arrive in order with their kinds, values and tags, and the bypass bins in order,
       for any group sizes and stalls
     - ``cabac_join/front``
     - proved, in ``make formal``
   * - c
     - From the merge to the packer, the descriptors hold the bits of the segments in order and
       the stop bit, each mark follows the last bit of its macroblock and comes no earlier than
       its verdict, the slice end carries the bin count, and the descriptor FIFO never overflows
     - ``cabac_join/desc``
     - proved, in ``make formal``
   * - c
     - The packer receives the whole slice within 25 cycles with up to 4 stall cycles
     - ``cabac_join/desc_bound``
     - proved to depth 27, in ``make formal``
   * - c
     - From the packer to the output, every item leaves once, unchanged and in order, through the
       item register and the hold
     - ``cabac_join/hold``
     - proved, in ``make formal``
   * - c
     - The merge receives the whole slice within 93 cycles with up to 4 stall cycles
     - ``cabac_join/front_count``, ``front_move``, ``front_rank``
     - proved, in ``make formal``
   * - c
     - The merge issues a segment in every cycle in which it holds a group or token, has the
       credit and does not owe a bypass run with an empty buffer. Every segment takes at least
       one bin of the group at the head, the group leaves with its last bin, and a bypass group
       is taken whenever the buffer has room for it
     - ``cabac_merge/progress``
     - proved, in ``make formal``
   * - c
     - The same within 34 cycles
     - ``open/cabac_join/front_bound``
     - undecided (abc bmc3 and abc pdr)
   * - c
     - The hold reads a word whenever all its words are in use and committed and its output
       FIFO has room, up to 24 stall cycles of the output
     - ``cabac_join/hold_full``
     - passes at depth 24, in ``make formal``
   * - c
     - From the merge to the output, every item of the slice has left and the coder is idle
       within 308 cycles with up to 4 stall cycles, with a hold of 16 words, which has room for
       the data of every macroblock of the slice
     - ``cabac_join/hold_facts``, ``hold_rank``
     - proved by induction, in ``make formal``

The job under ``dv/formal/cabac/open`` (``front_bound``, the tighter bound to the merge) is not
part of ``make formal``, because it is not finished. Progress from the two channels to the merge
is proved in ``make formal`` by the rank tasks ``front_count``, ``front_move`` and
``front_rank`` (see Join of the stages). Progress through the hold is proved in ``make formal``
by ``hold_facts`` and ``hold_rank`` with smtbmc bitwuzla and induction of depth 1, so its bound
does not depend on a search depth. The bound of 308 cycles comes from a rank and is loose,
because the rank counts the moves of one cycle one after another. The tasks build the hold with
16 words and put no rule on the data items of a macroblock. Their invariants show that the data
items of the macroblock in progress are fewer than the items of the slice, so they never
outnumber the 16 words and the hold always has room for the next one. With the 4-word hold of
the other tasks, ``hold_rank`` needed the
input rule that a macroblock gives at most 4 data items before its verdict, which a slice of 12
bins breaks (one macroblock of 12 segments of one bin gives up to 11). Progress through the merge
itself is proved by the ``progress`` task of ``cabac_merge`` (see Progress through the merge).
The four-bin coder is still not proved against the one-bin coder in ``make formal``, for the
reasons given under Composition for 12 bins.

The harnesses share ``fv_cabac_std_pkg``, which holds the low register, the outstanding count,
PutBit, EncodeBypass and EncodeFlush of clause 9.3.4 of the standard, written from the standard,
together with the bin-serial update of one bin and the stream model. The first bit of a slice is
counted as written, so that bit ``k`` of the slice data is bit ``k + 1`` of that stream. One bit
of the stream, at a place chosen freely, is followed, as in the packer proof.

Part b is proved in three jobs that meet in the stream taken as a binary number. Each chunk
extends the number after adding its carry at the newest bit. The bits in front of the newest 0
are final, because a carry stops at that 0, and the 0 and the 1s after it are pending. The model
(``extend`` in the package, in a register in ``fv_cabac_stream``) places the new bits of a chunk
by their distance from the end of the stream and follows the value of one bit from its arrival.
A bin or a segment is coded by the bin-serial update from the 10-bit low, and its chunk is the
part above those 10 bits, with the carry as its top bit. Every regular bin takes any rLPS of at
least 4 that leaves at least 128 for an MPS, so the proofs do not depend on Table 9-44.

``cabac_std_stream`` takes one bin per step, regular, bypass or terminate, and runs the
standard's encoder and the stream model on it. Both take the range and the number of
renormalizations of the bin from one range update, that of the standard with the bin's rLPS.
Its invariants are:

* the standard's written bits and outstanding bits together equal the length of the stream,
* while the standard holds outstanding bits, its low is below 512, the bin-serial low is that
  value plus 512, and the head of the stream is the first outstanding bit,
* the first bit stays 0 while it is outstanding, because low plus range never passes 510 then,
* the followed bit has the same value in the standard and in the stream wherever the standard
  holds it, and a pending bit of the stream is the head's 0 or a 1.

The job also asserts of every bin's chunk the rules that ``cabac_stream_segment`` assumes: the
carry is at most 1, a carry needs a head that is not the first bit of the slice, and a chunk
that arrives while the stream is empty has no carry and starts with a 0.

The job has two tasks. ``counts`` proves the invariants and rules that do not mention the
followed bit, and ``followed`` assumes them and proves the last item of the list. The
assumption is sound, because ``counts`` proves them for every reachable state without any
reference to the followed bit.

``cabac_stream_segment`` takes the same bins one per step and keeps two streams, one extended
by the chunk of every bin and one by the chunk of every segment as its last bin arrives. A
segment holds up to four regular or terminate bins and up to eight bypass bins in any order, as
the merge forms them, and a terminate bin of value 1 ends it. The segment so far is kept as low
moved up by its bins plus their adds, which is how stage 3 forms its chunk. The main invariant
states that the stream of bins equals the stream of segments extended by the segment so far.
The others bound the segment so far. Its value plus the range never passes low plus range at
the segment's start moved up by the same shifts, because the interval only shrinks, so the carry
of a segment is at most 1. Its oldest bit stays 0 in the first segment, and it holds a carry
only when the stream of segments has a head other than the first bit. The job assumes the rules
of every bin's chunk and asserts of every segment's chunk the rules that ``cabac_emit_stream``
assumes, which are the same rules plus a shift of at most 35 and at least 9 shifts in the
segment with the stop bit. An assumption of one job is asserted by another on the same bins, or
the same chunks, from the same reset, so no reachable case is left out. The cover task of
``cabac_stream_segment``, of depth 24, reaches the end of a slice of more than 40 bits and a
segment of several bins whose carry resolves a run of 1s.

``cabac_emit_stream`` drives ``alr_cabac_emit`` with one slice of any chunks that keep to those
rules and runs the stream model on the same chunks. Its invariants tie the head, the dropped
first bit and the run of 1s of the emit stage to the pending bits of the stream, and the bits
given to its final bits, and the followed bit of the descriptors to the followed bit of the
stream. It is split into the tasks ``counts`` and ``followed`` in the same way as
``cabac_std_stream``. No segment passes a macroblock limit, so there is no abort, and no slice holds I_PCM
samples, as in every slice of 12 bins. The start token, the chunks, the end token and the
followed bit of the descriptors come from ``fv_cabac_emit_drive``, which ``fv_cabac_emit_std``
shares. After the driver was shared, the job passed again in 36 s of wall time (``counts`` 35 s,
``followed`` 33 s, side by side), with the load average at 4 before the run and 16 three
minutes later.

The three jobs are proved by induction of depth 1 with smtbmc bitwuzla, so they hold for slices
of any number of bins or segments. The bit counts of the harnesses have 12 bits and every slice
stays below 4,000 renormalization events, which a slice of 12 bins never reaches (at most 76:
11 regular bins of 6 shifts, and 7 shifts, 2 flush shifts and the stop bit of the terminate
bin). The times below are wall and process time of one run of the jobs through
``dv/bin/run_formal``, one job at a time with the tasks of a job side by side, while other work
kept the load average of the machine between 16 and 20 on its 8 cores. The run of the three
jobs and ``cabac_low_product`` took 156 s of wall time. Before the followed bit had tasks of its
own, ``cabac_std_stream`` took 291 s and ``cabac_emit_stream`` 163 s, in a run two jobs at a
time at a load average between 19 and 22. With smtbmc yices or smtbmc boolector in place of
bitwuzla, ``cabac_std_stream`` in that form had not finished after 5 minutes at a load average
of 24, when it was stopped.

=========================== ============ ============ ============
Job                         Task         Wall time    Process time
=========================== ============ ============ ============
``cabac_std_stream``        ``counts``   35 s         18 s
``cabac_std_stream``        ``followed`` 55 s         52 s
``cabac_stream_segment``    ``prove``    42 s         37 s
``cabac_stream_segment``    ``cover``    6 s          3 s
``cabac_emit_stream``       ``counts``   48 s         44 s
``cabac_emit_stream``       ``followed`` 40 s         19 s
=========================== ============ ============ ============

Each job was run once as a bounded check against a fault applied to a copy, and each failed:

================================================================ ==========================
Fault                                                            Assertion that failed
================================================================ ==========================
``alr_cabac_emit``: a carry into a chunk without a 0 leaves a    Bits given and pending
run of 1s one too long (a branch that no test reaches)           bits (``cabac_emit_stream``,
                                                                 ``counts``)
``alr_cabac_emit``: the lead bit of the flush descriptor is      Followed bit
always 1                                                         (``cabac_emit_stream``,
                                                                 ``followed``)
The stream of segments in ``cabac_stream_segment`` drops the     Stream of bins against
carry of every chunk                                             stream of segments
The stream in ``cabac_std_stream`` drops the carry of every      Followed bit against the
chunk                                                            standard (``followed``)
``cabac_low_product``: one partial product placed one place too  Placed sum
far
================================================================ ==========================

The stream model used to place the bits of a chunk one at a time, in a loop of 35 conditional
increments of the stream length. With that form ``cabac_emit_stream`` passed once in 1,660 s of
wall time, and ``cabac_std_stream``, which then coded a whole segment per step against the
standard, did not finish in 40 minutes. The emit stage against the standard's encoder in one
harness (``fv_cabac_emit_std``) did not finish as a proof either, in 15 minutes with segments of
12 bins and in 10 minutes with segments of one bin, and now runs in the ``cabac_miter``
testbench only.

Join of the stages
^^^^^^^^^^^^^^^^^^

Part c proves the glue of ``alr_cabac`` between the stages: the input FIFOs, the front, the coded
FIFO and the token rule, the descriptor credit, the descriptor FIFO, the item register and the
hold. The stages whose own proofs cover them are replaced by stand-ins, which the job reads in
place of the RTL files of the same modules. A stand-in keeps the handshake and the timing of
its stage, leaves its stalls and group sizes to the solver, and asserts the input rules that the
proofs of its stage assume. Each stand-in codes a bin as one bit of its value, so a bin lost,
repeated or moved by the glue changes a bit of the stream that the harness follows.

.. list-table::
   :header-rows: 1
   :widths: 22 12 44 22

   * - Stand-in
     - Replaces
     - Behaviour
     - Covered by
   * - ``fv_cabac_join_hpc``
     - stages 1 and 2
     - Queue of 8 bins, ready for 4 while not initializing, results in groups of 1 to 4 that
       stop at a macroblock end
     - ``cabac_hpc_contexts``, ``cabac_hpc_update``
   * - ``fv_cabac_join_merge_in``
     - merge
     - Takes groups, tokens and bypass groups at any time and issues no segment
     - ``cabac_merge``
   * - ``fv_cabac_join_merge_out``
     - merge
     - Issues the slice start, segments of free content with up to 12 bins in all and the stop
       on the last, and the slice end, only with credit
     - ``cabac_merge``
   * - ``fv_cabac_join_low``
     - low update
     - The three valid stages and the count in flight of the RTL, with the bits of the segment in
       bin order as the chunk
     - ``cabac_low`` and the ``cabac_low_*`` jobs
   * - ``fv_cabac_join_emit``
     - emit stage
     - One register stage, descriptor kinds, marks, bin counts and a verdict at every macroblock
       end, a stop bit behind the last bin, no abort
     - ``cabac_emit_stream``, with ``cabac_stream_segment`` and ``cabac_std_stream`` for the
       chunks it takes
   * - ``fv_cabac_join_pack_in``
     - packer
     - Takes a descriptor at any time
     - ``cabac_pack_bit``
   * - ``fv_cabac_join_pack_out``
     - packer
     - The items the packer gives for each descriptor, numbered, with free byte counts and waits.
       Up to 4 times a slice a descriptor of bits takes a further step, which gives a data item
       of two bytes, as a descriptor of more than 16 bits does in the packer
     - ``cabac_pack_bit``

The job ``cabac_join`` has these tasks. The safety tasks are proved by induction of depth 1
with smtbmc bitwuzla (``fifo_*`` with yices, depth 3), so they hold for any number of cycles and
any stalls. ``desc_bound`` is a bounded check with abc bmc3 that carries only the deadline, so
that the data does not enter it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Task
     - Harness and invariants
   * - ``fifo_*``
     - ``fv_cabac_join_fifo`` follows one freely chosen entry of ``alr_fifo`` at depths 2, 4, 8
       and 16, the depths of the FIFOs of ``alr_cabac`` and its hold. The count equals the entries
       in less the entries out, and the followed entry sits at its place behind the read pointer.
   * - ``front``
     - ``fv_cabac_join_front`` feeds a slice of 1 to 12 bins of any mix, formed in the first
       cycle, in groups of any size. Every item between the feed and the merge (coded FIFO, result
       register and queue of the stand-in, the front's head register and the regular FIFO behind
       it) is the entry of the slice at its place, the FIFO holds groups only while the head
       register holds one, and the bypass FIFO holds the next bypass bins.
   * - ``front_count``
     - ``fv_cabac_join_front`` with counts only. The harness counts the entries that have passed
       each edge between stages, and the difference of two neighboring counts equals what the
       stage between them holds.
   * - ``front_move``
     - The same harness, with the counts of ``front_count`` assumed. In every cycle without a
       stall, until the slice is through, an entry or bypass bin passes an edge, the feed starts
       or the initialization ends.
   * - ``front_rank``
     - The same harness, with the counts and the move assumed. The rank rises in every cycle
       without a stall and stays within 86, so the merge has the whole slice by cycle 93.
   * - ``desc``
     - ``fv_cabac_join_desc`` follows one bit of the segments, chosen freely, to the packer. The
       descriptor FIFO, the emit stage, the two low stages and the merge's segment hold the bits
       from their place on, the marks sit at the ends of their macroblocks, the counts of marks,
       verdicts and macroblocks agree, the FIFO count plus the items in flight stays within
       the credit, and the input FIFOs, the front and the stage 1 and 2 stand-in stay empty.
   * - ``desc_bound``
     - The same harness to depth 27: the slice end reaches the packer and every verdict is given
       within 25 cycles, with up to 4 stall cycles of the merge and the packer.
   * - ``hold``
     - ``fv_cabac_join_hold`` checks the numbered items of the packer stand-in at the output. The
       output FIFO, the word read from the hold RAM, the words in the RAM (with the side FIFO for
       flag words) and the item register hold the items in order, the hold's own rules (no
       output FIFO overrun, one push per cycle, a side item for every flag word) hold, and the
       input FIFOs, the front and the stage 1 and 2 stand-in stay empty.
   * - ``hold_facts``
     - The same harness with a hold of 16 words, and the invariants of the rank argument below
       without the rank itself.
   * - ``hold_rank``
     - The same build with the invariants of ``hold_facts`` assumed and a rank of the work left
       from the merge to the output. The rank falls in every cycle without a stall until the
       slice end has left and the coder is idle, which bounds the slice at 308 cycles with up to
       4 stall cycles.

The harnesses build ``alr_cabac`` with 8 contexts, room for 2 groups on each channel (on the
regular channel the front's head register and a FIFO of one group), a descriptor FIFO of
depth 4 and a hold of 4 words (16 words in ``hold_facts`` and ``hold_rank``), so that full FIFOs
and a full hold are reached in few cycles.
Without the rank tasks the whole job passed in 2 min 14 s of wall time and 2 min 59 s of process
time with two solver processes (``sby -j 2``), at a load average of about 12 on the 8-core
machine. With ``hold_rank`` alone added it passed in 4 min 19 s of wall time and 5 min 41 s of
process time with three solver processes (``sby -j 3``), at a load average between 16 and 19, of
which ``hold_rank`` took 243 s. With ``front_count``, ``front_move`` and ``front_rank`` alone
added it passed in 4 min 39 s of wall time with ``sby -j 3`` at a load average between 17 and
19, and those three tasks took 73 s, 69 s and 142 s of process time. In its present form, with
the 16-word hold, the further steps of the packer stand-in, ``hold_facts`` and the head register
of the front, the whole job passed in 4 min 52 s of wall time and 8 min 28 s of process time
with two solver processes (``MAKEFLAGS=-j2``) at a load average between 3 and 5. ``hold_rank``
set the wall time, at 290 s, and ``hold_facts`` ended at 217 s. Before the head register, run
alone, ``hold_rank`` took 359 s, and 429 s before its invariants were moved to
``hold_facts``. ``make formal`` starts every task of the job at once. Copies of the RTL
with the token rule without the range coder's idle flag, with the credit compare ``<=`` in place
of ``<``, and with the hold's direct path taken while the RAM holds words each fail their task.

The argument for a slice of up to 12 bins is compositional. ``front`` gives the merge the bins of
the slice in order, ``cabac_merge`` forms segments of them in order, ``desc`` hands the packer
their bits in order with the stop bit and the marks, ``cabac_pack_bit`` places every descriptor
bit in the bytes, ``hold`` passes the items to the output in order, and the FIFO proof covers every
FIFO on the way. The bit of the stream and the bit count are compared at the packer, where the
stream is still in bits. ``cabac_merge`` passes the slice tokens between the groups in their
place with their content, for any stalls. No abort or I_PCM segment enters these slices. Progress is
proved in ``make formal`` from the two channels to the merge (``front_rank``), through the merge
(``cabac_merge``, ``progress``), from the merge's stand-in to the packer (``desc_bound``) and on
to the output (``hold_rank``). How these meet is described under Composition for 12 bins.

Progress up to the merge is proved by induction of a rank. Each entry of the slice counts the
stage it has reached (1 in the front's head register or the regular FIFO, 2 in the front, 3 in
the queue and 4 in the result register of the stand-in, 5 in the coded FIFO, 6 taken by the
merge), each bypass bin counts 1 in its FIFO and 2 once taken, and the start of the feed and
the end of the context initialization count 1 each. Every cycle without a stall raises this
rank until the slice is through, and the rank is at most 86 for 12 bins, so with up to 4 stall
cycles the merge has the whole slice by cycle 93. "Through" counts entries and bypass bins
only. That they are the slice's, in order and with their kinds, is the statement of ``front``.

The harness does not form the rank from what the FIFOs and registers hold. It counts the entries
that have passed each edge between two stages, a slice token that skips the front and stage 1
and 2 passing their edges in the same cycle, and the rank is the sum of these counts and the two
flags. Its rise then follows from the moves of one cycle by addition, without a weight times a
stage count. The proof is split into three tasks of the same harness, each an induction of depth
1 with smtbmc bitwuzla that leaves out the data invariants of ``front``:

* ``front_count`` asserts that the difference of two neighboring counts equals what the stage
  between them holds, that the counts do not fall along the path, and the bounds of the FIFOs,
  the feed and the stand-in,
* ``front_move`` assumes these and asserts that something moves in every cycle without a stall
  until the slice is through, and that the initialization only starts as a token moves,
* ``front_rank`` assumes both and asserts the rise of the rank, its bound and the deadline.

Each assumption is proved by an earlier task on the same harness, design and input rules from
the same reset, and no task assumes what a later one proves, so no reachable state is left out.
The three tasks also drop the input assertions of the stand-ins (``JOIN_INPUTS_PROVED`` and, for
``fv_cabac_join_hpc``, ``chformal -remove`` in the script), which ``front`` and ``desc`` prove.

============================================================== =================== =============
Form of the rank argument                                      Engine              Result
============================================================== =================== =============
One task on the invariants of ``front``, rank from the stage   smtbmc bitwuzla     passed once,
contents times their weights                                                       674 s
The same                                                       smtbmc yices        not finished
                                                                                   in 9 min
The invariants of ``front`` assumed, rank asserted             smtbmc bitwuzla     not finished
                                                                                   in 14 min
The same                                                       smtbmc yices        not finished
                                                                                   in 5 min
The same                                                       abc pdr             frame 21
                                                                                   after 14 min,
                                                                                   stopped
Counts only, rank from FIFO sums, one task                     smtbmc bitwuzla,    not finished
                                                               yices, abc pdr      in 5 to 8 min
Counts, move and rank in three tasks, rank as a sum of weights smtbmc yices        counts 178 s,
times stage counts                                                                 move 27 s,
                                                                                   rank not
                                                                                   finished in
                                                                                   5 min
Counts, move and rank in three tasks, rank as a sum of edge    smtbmc bitwuzla     passed, 33 s,
counts (``front_count``, ``front_move``, ``front_rank``)                           30 s and 59 s
The same                                                       smtbmc yices        counts 39 s,
                                                                                   move 36 s,
                                                                                   rank not
                                                                                   finished in
                                                                                   3 min
============================================================== =================== =============

The times are wall times of single tasks run three at a time beside other work, at a load
average between 15 and 20 on the 8-core machine. The three tasks in their final form were also
run once as a cover of the ``front_rank`` configuration with smtbmc yices, which reached the end
of a 12-bin slice at step 9 under all the assumptions, so the assumptions are not vacuous. In a
copy of ``alr_cabac_front`` in which the slice end token never leaves the front,
``front_count`` still passes, ``front_move`` fails its induction, and a bounded check of the
move to depth 30 (smtbmc yices) fails at step 7.

``front_bound``, the bounded check of the deadline at 34 cycles (depth 36, abc bmc3), reached
step 14 in about 5 minutes and was stopped. The same deadline as a proof with abc pdr had not
been decided after 15 minutes, with frame 28 reached, at a load average of about 17. The bound
of 34 cycles is therefore open, and the proved bound is 93.

``hold_full`` found a hang of the hold in 20 cycles with ``HOLD_WORDS`` 4 and up to 24 stalls
of the output. Its pointers then had the width of the RAM address, so a RAM whose words were all
in use had its commit address equal to its read address, which the hold took for nothing
committed. A macroblock wrote four data words into the hold before its verdict (input), which
had to leave once the verdict arrived and alr_nal took items (expected), but no word was read
again (observed). With 2048 words the same state follows when a long stall of alr_nal fills the
whole RAM behind a committed macroblock. The pointers of ``alr_cabac_hold`` now carry one bit
above the RAM address, with an assertion that ties them to the held count, and ``hold_full``
asserts that a RAM full of committed words is read whenever the output FIFO has room. It passes
to depth 24 in about 30 s. In simulation, ``cabac.hold_full`` fills the 2048-word hold with
committed words and then resumes the output, with a cover on that state (see Output hold
full). On a copy of the tree with the earlier pointers it stops at its watchdog.

The bounded check that every item leaves the hold within 40 cycles was false for the harness in
two ways. With the packer stand-in free to give a data item for every descriptor, a macroblock
can fill the 4-word hold before its verdict. The item register then waits, the packer and the
descriptor FIFO fill, and the credit holds back the segment that would end the macroblock, so
the coder stops for good. A bounded check (abc bmc3) reached that state at step 28: the slice
start, then segments of one or two bins without a macroblock end, 11 bins in all, whose first
five data items fill the hold and the item register while four descriptors wait. The design's
hold has room for a macroblock up to its bit limit (Entropy coder and bitstream writer,
Macroblock size limit), so these checks gave a macroblock at most 4 data items. With that
rule, abc bmc3 found a trace in 31 s in which the slice end had not left by cycle 40 after 4
stall cycles (9 of its 10 items out), so the bound of 40 cycles is false. With the deadline at
48 cycles, abc bmc3 had not decided the step at the deadline after 11 minutes,
and with the deadline at 56 cycles abc pdr was still at frame 22 after 12 minutes, when both
were stopped. These checks read the stand-ins' input rules as proved, as ``hold`` does. Without
that, abc bmc3 reached only step 33 in 2 minutes.

``hold_rank`` states progress as a rank instead, proved by induction of depth 1 with smtbmc
bitwuzla. Every token of the slice (the slice start, up to 12 segments and the slice end) counts
the moves it still has to make: 20 before the merge issues it, one less at each of the seven
register stages to the descriptor FIFO, 12 in that FIFO (6 for the slice end once its mark is
made), 5 as an item in the item register, 4 as an uncommitted word of the hold, 3 as a
committed one, 2 while it is read and 1 in the output FIFO. Each of the 4 further steps that
the packer stand-in may still take on a descriptor counts 6, because such a step makes an item
of weight 5. The rank is 304 at the start and falls by at least 1 in every cycle without a stall
until the tokens weigh nothing, so with up to 4 stall cycles the coder is idle with every item
out by cycle 308. The bound is loose because the moves of one cycle are counted one
after another. ``hold_facts`` proves the invariants of ``hold`` and the ones below on the 16-word
build, and ``hold_rank`` assumes them and proves only the rank. The assumption is sound for the
same reason as in the rank tasks of the front: both tasks read the same design, harness and input
rules from the same reset. The invariants are:

* the merge stand-in issues the slice start first, the segment with the stop as the last of
  the bins and the slice end last, and each is in one place on the way to the output,
* the descriptor FIFO and the stages in front of it stay within the credit, and the packer is
  at the second step of a slice end only with the slice end at the head of the FIFO,
* the hold's count of verdicts ahead of their marks, plus a verdict in the emit stage, equals
  the marks between the emit stage and the hold, with the stop's verdict owed the mark of the
  slice end,
* the words from the commit address on are data, and while no verdict is ahead they are no
  more than the data items of the macroblock in progress, whose end is still in front of the
  emit stage,
* the data items of the macroblock in progress are fewer than the items made and at most 16,
  and the items made and still to come are at most the bins issued plus 3 plus the further
  steps of the packer taken so far,
* the items made are fewer than the 32 numbers of the harness.

A copy of the hold that refuses an item once three words are in use fails the induction step.
This was run with the 16-word hold before the rank was split from its invariants and before the
packer stand-in took further steps, and it failed the first rank assertion. A cover run of the
16-word build with the further steps (smtbmc yices, once, outside ``make formal``) reached the end
of a slice after all 4 further steps at step 19, so those steps are not excluded by the input
rules.

Progress through the merge
^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``progress`` task of ``cabac_merge`` runs the harness of the ``order`` task with the real
``alr_cabac_merge`` and adds a rank of the head of the coded FIFO. The work of a group is its
bins not yet issued: the bypass run still owed and every regular bin from the next lane on with
its own bypass run. A token has a work of 1. A cycle is blocked when the credit is not given, or
when a run is owed and the bypass buffer is empty. The task asserts, for any groups, tokens,
bypass groups and credit:

* a head that is not blocked issues a segment in that cycle,
* a bypass group is taken whenever the buffer holds at most 8 bins,
* every segment takes at least one bin and at most the work of the head, the work falls by
  exactly the bins of the segment, and the head leaves the FIFO with the segment that ends its
  work,
* the cycles a head has waited are at most the bins issued from it plus its blocked cycles.

A group of work W therefore leaves within W cycles plus its blocked cycles. A group has a work of
at most 256 (4 regular bins with runs of 63), and the groups and tokens of a slice of 12 bins
together have a work of 14. The harness assumes that a head is blocked for fewer than 65,535
cycles, so that its counters do not wrap. The task is an induction of depth 1 with smtbmc
bitwuzla that keeps the invariants of ``order``. It passed in 234 s of wall time and 163 s of
process time run alone at a load average of 24, and the whole job, both tasks side by side, in
131 s of wall time at a load average between 8 and 10. A copy of the merge that issues with a
run owed only when none is owed, ignoring the bins in its buffer, fails the first assertion at
step 2 of a bounded check.

Composition for 12 bins
^^^^^^^^^^^^^^^^^^^^^^^

The reference of the parts is the one-bin procedure of clause 9.3.4 in ``fv_cabac_std_pkg``
(range update, PutBit, EncodeBypass and EncodeFlush, one bin at a time), which codes the same
bins as the one-bin coder ``fv_onebin`` of the simulation miter. ``fv_onebin`` itself is not
part of any proof. Part a gives, for every group that stage 1 takes and every segment that stage
3 forms, the range, shift and add of each bin that the one-bin procedure gives for the same bins
in order, for any number of groups and so for every mix of regular, bypass and terminate bins.
Part b gives the bits of the standard's encoder for any sequence of such segments, and the
packer proof places them in the bytes. Part c shows that the glue hands each part the bins,
results, segments, descriptors and items in the order that its proof assumes, and that the slice
ends. The table names, for every assumption of a job, the job or the fact that covers it.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Job
     - Assumption
     - Proved by
   * - ``cabac_hpc_contexts``, ``cabac_hpc_update``
     - Bins and slice tokens reach stage 1 in slice order
     - ``cabac_join/front``
   * - ``cabac_merge`` (both tasks)
     - The heads of the coded FIFO and the bypass FIFO stay until taken, with groups of 1 to 4
       results and bypass groups of 1 to 8 bins
     - ``cabac_join/fifo_*``, ``cabac_join/front`` (input rules of ``fv_cabac_join_hpc``)
   * - ``cabac_low`` and the ``cabac_low_*`` jobs
     - Segments as the merge forms them
     - ``cabac_merge/order``
   * - ``cabac_std_stream``
     - Every regular bin has an rLPS of at least 4 that leaves at least 128 for the MPS
     - ``cabac_hpc_update`` (stage 2 takes rLPS from Table 9-44, every entry of which meets
       the rule)
   * - ``cabac_stream_segment``
     - The chunk of every bin keeps the carry rules, and a segment holds up to 4 regular or
       terminate bins and up to 8 bypass bins, ended by a terminate bin of value 1
     - ``cabac_std_stream``, ``cabac_merge/order``
   * - ``cabac_emit_stream``
     - The chunk of every segment keeps the same rules, with a shift of at most 35
     - ``cabac_stream_segment``
   * - ``cabac_emit_stream``, the ``cabac_low_*`` jobs
     - No abort and no I_PCM segment
     - The slice: 12 bins give at most 76 bits, far below the limits of Macroblock size limit
   * - ``cabac_pack_bit``
     - Runs of fewer than 1,000 bits and slices of fewer than 3,000 bits
     - ``cabac_outstanding`` (the run is at most the 76 events of the slice)
   * - ``cabac_join/front`` and its rank tasks
     - Stages 1 and 2 behave as ``fv_cabac_join_hpc``
     - ``cabac_hpc_contexts``, ``cabac_hpc_update``
   * - ``cabac_join/desc``, ``desc_bound``, ``hold``, ``hold_facts``, ``hold_rank``
     - Segments as ``fv_cabac_join_merge_out`` issues them, and the low update and emit stage
       as their stand-ins
     - ``cabac_merge/order``, ``cabac_low``, ``cabac_emit_stream``
   * - ``cabac_join/hold``, ``hold_facts``, ``hold_rank``
     - The packer gives one item of 0 to 2 bytes, or none, at the last step of each descriptor,
       and a data item of 2 bytes at each earlier step, of which a slice has at most 4
     - ``cabac_pack_bit`` asserts that a step that does not finish a descriptor takes 16 of its
       bits and gives a data item of 2 bytes, and a slice of 12 bins has at most 76 bits, so
       it has at most 4 such steps
   * - ``cabac_join/front_rank``, ``desc_bound``, ``hold_rank``
     - At most 4 stall cycles of the stand-ins of the merge and the packer
     - not proved for the real merge and packer, see below

Every proof of order, content and bits is an induction, so it holds for any number of cycles and
any stalls, and no search depth limits it. The slice of 12 bins enters as the slice that
``fv_cabac_feed`` and ``fv_cabac_join_merge_out`` form (``SLICE_BINS`` 12), as the counts of the
stream proofs (fewer than 4,000 renormalization events against at most 76), and as the ranks of
the progress tasks. The progress bounds for 12 bins are 93 cycles to the merge, W cycles plus
the blocked cycles for each head in the merge (14 issues for the whole slice), 25 cycles from the
merge's stand-in to the packer (bounded check of depth 27) and 308 cycles to the output, each
with at most 4 stall cycles of the stand-ins.

The miter is not met in ``make formal``, because one assumption of part c is not proved. The
progress bounds of the three rank tasks and of ``desc_bound`` hold for at most 4 stall cycles of
the stand-ins of the merge and the packer. The real merge spends a cycle on every segment of a
group after the first, waits for bypass bins and for the credit, and the packer spends up to 4
further steps on long descriptors, which ``fv_cabac_join_pack_in`` counts as stalls. These stall
counts are not shown for the real stages, and the credit and the front wait on each other, so
the bounds of the halves do not add up to a bound of the coder. Run once outside ``make formal``
with up to 160 stall cycles in ``front_count``, ``front_move`` and ``front_rank`` (the merge has
the slice by cycle 249) and up to 200 in ``hold_facts`` and ``hold_rank`` (the coder is idle by
cycle 504), the tasks pass as well, so the rank arguments do not rest on the small stall count.
``hold_rank`` took 306 s of that run. That the slice ends in the whole
coder is argued from the statements per cycle of ``front_move``, ``cabac_merge/progress`` and
``hold_rank``, and is not proved. The assumption of ``cabac_merge/progress`` that a head is
blocked for fewer than 65,535 cycles rests on the same argument. For a slice that ends, the
order, the content and the bits of the output follow from the jobs in the table, from the same
contexts at the slice start. The context initialization is covered by simulation only.

The one-job miter under ``dv/formal/cabac/open`` does not finish (see Entropy coder and
bitstream writer, Coder miter), and the Verilator run of ``cabac_miter`` is a simulation.

Simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``cabac_miter`` testbench runs the parts as concurrent assertions. Beside the miter against
the one-bin coder, it drives ``fv_cabac_join`` with the same slices, on the design's own context
initialization (the contexts are taken as the first group reads them), with ``a_join_bit``,
``a_join_slice``, ``a_join_deadline`` and ``a_join_commit``. Both harnesses take the slice, its
entries and bypass stream, the feed, the four-bin coder and the watch of its output from one
module, ``fv_cabac_slice_core``. It also drives
``fv_cabac_emit_std`` with random segments of up to 12 bins, one slice after another from a
generator of its own, with ``a_emit_std_bit``, ``a_emit_std_place``, ``a_emit_std_run`` (the head
and run of 1s against the outstanding count) and ``a_emit_std_count``, and
``fv_cabac_emit_stream`` with the same chunks, with ``a_emit_stream_head``,
``a_emit_stream_given`` and ``a_emit_stream_bit``. In a copy of ``alr_cabac_emit`` whose run of 1s
after a new head was one too long, ``a_emit_std_count``, ``a_emit_std_run`` and
``a_emit_stream_given`` fired in the first slice of segments. A first copy with the fault in the
resolved run of a carry without a 0 in its chunk was not caught, because no test reaches that
branch (see Holes). ``cabac_emit_stream`` fails on a copy in which that run is one bit too
long.

========================== ================================================================
Variant                    Result
========================== ================================================================
``cabac_miter.default``    pass: 4,000 slices of up to 12 bins, the longest 23 cycles after
                           the context initialization, and 686 slices of random segments
                           through the emit stage
``cabac_miter.first_put``  pass: 300 runs of the slice below with random group sizes
========================== ================================================================

The slice of ``cabac_miter.first_put`` (9 bins, SliceQP 19: a terminate bin of value 0 that
closes macroblock 0, a regular bin, a bypass bin of value 1, a terminate bin of value 0, a
bypass bin of value 1, a regular bin that closes macroblock 1, a terminate bin of value 0 that
closes macroblock 2, and terminate bins of value 0 and 1, the second closing macroblock 3) has
the standard put the first bit, which ``firstBitFlag`` drops, at the first bypass bin. When
bins 1 to 5 form one segment, stage 3 sees them only at the segment's end, where the first bit
is still the head and the top bit of low is set, so the put cannot be told from the segment.
``alr_cabac`` used to take the first bit as put only at a later segment and reported 9 bits for
macroblock 3 against 10. ``B`` (Encoding rules, Bits per macroblock) now drops the first bit at
the first renormalization, which every segment shows, and the model, ``cabac_ref``, the one-bin
coder and ``alr_cabac_emit`` follow it. On this slice both counts give macroblock 1 2 bits and
macroblock 3 10 bits. The result depends on how the bins are grouped, so the variant runs the
slice 300 times with random group sizes. The case was found when the random sequence of the
default variant changed, at slice 3,735, and the default variant keeps its former sequence.

Mutants
-------

``make mutants`` runs ``dv/bin/mutants run`` on every row of ``dv/mutants/table.tsv``. A row is
a one-line fault in ``rtl/``, given as the file, the line number, the old and the new text and
the test variant that must catch it. For each row the script copies ``rtl``, ``dv``, ``syn`` and
the Makefile to ``build/mutants/<id>/tree``, replaces the old text with the new one, builds the
reference model there and runs the variant in the copy. The design itself is never changed.
Rows run side by side, one for every two jobs (``JOBS``).

=================== ==========================================================================
Outcome             Rule
=================== ==========================================================================
Killed              The variant fails.
Proved equivalent   The variant passes and ``dv/mutants/equiv/mutant_<id>.sh`` exits with 0.
Waived              The variant passes and ``dv/mutants/waivers.txt`` names the row with its
                    reason. At most two rows may be waived.
Failure             Any other survivor, a row whose line no longer holds its old text, a build
                    that fails or a wall-clock time-out. None of them counts as a kill.
=================== ==========================================================================

Drawing rows
~~~~~~~~~~~~

``dv/bin/mutants draw UNIT COUNT TEST`` appends rows for one unit. The candidates are the lines
of the unit's own files that assign or test a value and that one of the fault operators can
change, outside ``ifndef SYNTHESIS`` blocks and constant tables. A line is a control line when
it holds ``if`` or ``case``, a state, valid, ready, count, pointer, flush, busy or idle name, or
loads a register from its ``_nxt`` value, and a data line otherwise. Each class is shuffled with
``shuf`` on a fixed random source named after the unit and class, and half of the new rows come
from each. The fault is the first of 14 fixed operators (``==`` and ``!=`` swapped, ``&&`` and
``||`` swapped, ``+`` and ``-`` swapped, a constant bit inverted, ``>`` to ``>=``, ``<`` to
``<=``, a condition negated, ``&`` and ``|`` swapped, ``~`` dropped) that applies to the line,
tried from a position given by the row number. A fifth argument (``control`` or ``data``) draws
every row from one class, which is used only to bring a unit back to half control lines. Rows
are committed before they run, and later draws only add rows. A row never leaves the table.
When its line is rewritten, the same fault moves to the line that now does the same job, and
the row keeps its number, its fault and its class.

Every unit has at least five rows, and ``alr_fd``, ``alr_rec``, ``alr_se`` and ``alr_cabac``
at least eight. Rows 78 to 82 were drawn on control lines so that every unit has at least half
of its rows on control lines.

Ten rows had left the table earlier, without a record of whether their tests caught them, and
are back with their original faults. Rows 17, 18 and 19 were drawn from the first range stage
and bin window before those files were committed, and left when drawing was limited to the files
of a unit's file list. Their lines are unchanged in the committed files, apart from the line
numbers. Rows 22, 23 and 24 left when the one-bin coder gave way to the four-bin range coder, and
rows 28 and 29 when the block scheduler of ``alr_fd`` was rewritten. Rows 47 and 50 left when
their lines were removed. No fault was redrawn or rewritten. Each row now lies on the line below.

==== ========================= ============================================================
Row  Present line              Job of the original line
==== ========================= ============================================================
17   ``alr_cabac_hpc_range``   Ready of the group register, the same line
18   ``alr_cabac_hpc_range``   Load of the output count and results, the same line
19   ``alr_cabac_hpc_window``  Write loop of the window entries, the same line
22   ``alr_cabac_merge``       A terminate bin of value 1 flushes. The one-bin sequencer
                               tested the bin, the merge now sets the flush flag from it
23   ``alr_cabac``             Busy while a bin is offered on either channel, now while one
                               is taken on either channel
24   ``alr_cabac_hpc_range``   rMPS as the range less rLPS, now the difference that gives it
28   ``alr_fd_sched``          Readiness of block 2, the same condition as row 79
29   ``alr_fd_sched``          Launch of the decided candidate into reconstruction, now the
                               load of the older slot's decision
47   ``alr_se_reg_queue``      Barrier set at the macroblock marked as above the safe weight.
                               The bypass queue lost its barrier, and the barrier of the
                               regular queue is the one left
50   ``alr_cabac_hpc_window``  The first group after a reset or flush starts a macroblock.
                               The front's boundary flag is gone, and the window's
                               first-group flag now does this
==== ========================= ============================================================

Rows 17, 18, 22, 23, 24, 28, 29, 47 and 50 are caught by their tests. Row 19 survives
``cabac.stall`` and is proved equivalent (below).

Row 81 follows its line in ``alr_cabac`` after stage 3 got its clock from its own work alone.
The drain flag whose end it tested is gone, and its fault, ``==`` and ``!=`` swapped on the test
of the low pipeline, now sits on the busy term of stage 3, with its old and new text updated.

Row 36 follows its line in ``alr_cabac_low`` after the low update went from five stages to
two. The add of the low halves of the carry-save pair, whose width cast it turned from ``+`` to
``-``, is gone, and the same fault now turns the first ``+`` of the update stage's add, which
forms the new low and the chunk from the pair, into ``-``.

Row 77 follows its line in ``alr_cabac_front`` after the front got a head register. The pop
of the head group after a token, which tested for one entry left, is gone, and its fault,
``==`` and ``!=`` swapped, now sits on the test that the head group is finished.

Rows 41 and 61 follow their lines in ``alr_nal_beat`` after the abort moved from the ready of the
beat assembler to its take. Each keeps its fault, ``&&`` to ``||`` after the first term, on the
rewritten line, and its old and new text were updated with the line.

========== ==== ======= ==== ====== ========== ======
Unit       Rows Control Data Killed Equivalent Waived
========== ==== ======= ==== ====== ========== ======
alr_regs   5    3       2    5      0          0
alr_fetch  5    3       2    4      1          0
alr_cd     5    3       2    5      0          0
alr_fd     12   7       5    9      3          0
alr_rec    8    4       4    7      1          0
alr_chroma 5    3       2    4      1          0
alr_nbr    5    3       2    5      0          0
alr_rc     6    3       3    6      0          0
alr_se     9    5       4    8      1          0
alr_cabac  17   9       8    15     1          1
alr_nal    5    3       2    5      0          0
Total      82   46      36   73     8          1
========== ==== ======= ==== ====== ========== ======

Two rows survived the variant first named for them and now name the variant that catches them.
Row 31 keeps the valid bits of the inverse transform in ``alr_rec_inv`` through a flush or a
reset alone. It survives ``loop.default`` and is caught in ``loop.schedule`` by the assertion
``a_inv_chain`` of ``alr_rec``. Row 81 stops the clock of the coder's stage 3 while the low
pipeline holds a segment and nothing else in the coder can move, and runs it while that pipeline
is empty. It survives ``cabac.short`` and is caught in ``cabac.pause``, where the faulty copy
keeps the bit count of a macroblock inside the coder until 64 idle output cycles have passed.

Row 80 negates the test of ``mb_end`` in the run length of ``alr_cabac_front``. A run then ends
after its first bin, or after the second when the first closes a macroblock, so stage 1 gets
about one regular bin per cycle instead of up to four. Stage 1 still ends every group at a
macroblock end, so the stream, the bit counts, the marks and the verdicts stay correct, and only
the throughput falls. In ``top.perf`` the faulty copy codes 1.19 bins per cycle at QP 22 against
3.61 without the fault. ``cabac.stall`` catches the row in its first runs, because the
testbench compares every transfer into stage 1 with the regular groups that it has sent. A run
must hold the bins from where the previous run stopped up to the next slice token, through the
bin with ``mb_end`` or to the end of the group, whichever comes first.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/equiv/prove_module.sh`` applies a row to a copy of its file and compares the module
before and after. Yosys reads both with ``read_slang``, and ``equiv_make``, ``equiv_simple -seq
2``, ``equiv_induct -seq 2`` and ``equiv_status -assert`` must prove every matched signal and
register equal. An unproven signal, a tool error or a row whose line has changed fails the
proof.

==== ========================== =================================================================
Row  Module                     Reason
==== ========================== =================================================================
3    ``join_line_probe``        The function ``join_line``, which ``alr_chroma`` calls at one place,
                                is the same before and after.
7    ``alr_fetch_axi``          With ``page_left`` equal to ``beats`` the clamp assigns the value
                                that ``beats`` already holds.
19   ``alr_cabac_hpc_window``   The extra pass writes ``entry_r[12]``, outside the array.
30   ``alr_fd_satd``            The extra pass writes ``residual[8]``, outside the vector.
38   ``alr_fd_satd``            The extra pass writes ``abs_r[64]`` to ``abs_r[71]``, outside the
                                array.
67   ``alr_fd_satd``            The extra pass writes ``col2_r[8]``, outside the array.
71   ``alr_rec_fwd``            The extra pass writes ``o[8]`` to ``o[11]``, outside the vector.
73   ``alr_se_byp_queue``       With eight or more bins queued both forms take eight lanes, and
                                with fewer both take the count.
==== ========================== =================================================================

A write through an index outside an array does nothing (IEEE 1800-2017, section 7.4.6). The
proofs of rows 19, 38 and 67 pass ``--no-implicit-memories`` to ``read_slang``, so every array is
read as plain registers and each constant index is resolved at elaboration, where an index
outside the array selects no register. With memory inference the faulty writes become ports of
the memory at addresses 64 to 71, and ``memory_map`` followed by ``opt`` leaves 3 cells of the
faulty module against 819 of the original, so that route cannot decide the row. To show that
the register route sees a write that lands inside the array, the same proof was run on a copy
of row 38 that writes ``abs_r[(8*y+x)%64]``, and it failed with 120 unproven bits, those of
``abs_r[0]`` to ``abs_r[7]``.

Waived row
~~~~~~~~~~

Row 46 makes the path search of ``alr_cabac_hpc_window`` start at lane 6 instead of lane 2.
Lane 3 then sets the path that is already the default, and lanes 4 to 6 do not exist. Their
reads give x, and an ``if`` whose condition is x does not execute its branch (IEEE 1800-2017,
section 12.4), so a simulator that follows the standard gives the original result. No proof
holds. ``read_slang`` merges the untaken branch into the path as x, so ``prove_module.sh``
leaves bit 3 of the path unproven, and a proof that lets the reads take any value fails as it
should. With a 1 the loop clears the path, and when no open
lane of 0 to 3 holds an LPS the range stage then selects no unit and loads a range of 0. A
synthesis tool may make that choice, so no equivalence is claimed.

Run time
~~~~~~~~

Measured on this machine with ``JOBS=2``, so one row at a time, under ``nice`` while other builds
and layouts shared its eight cores (a load of 14 to 25), starting from an empty build folder:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Run
     - Wall time
   * - ``make mutants`` on rows 1 to 77, proofs included
     - 75 min 23 s
   * - Rows 78 to 82, in a run of their own beside the one above and without its compiler cache
     - 17 min 34 s
   * - Row 31 on ``loop.schedule`` and row 81 on ``cabac.pause``
     - 87 s and 20 s
   * - Rows 80 and 81 together, on ``cabac.stall`` and ``cabac.pause``, without ``nice`` at a
       load of about 5.5
     - 33 s
   * - The ten rows brought back (17 to 19, 22 to 24, 28, 29, 47 and 50), at ``JOBS=8`` so four
       rows side by side, at a load of about 5
     - 2 min 40 s

The whole table therefore takes about 93 minutes at ``JOBS=2``. The proofs of rows 38 and 67
took between 30 s and about 8 minutes each at this load. ``.ci/run`` leaves ``JOBS`` at
the number of cores, so four rows run side by side there, and that time has not been measured.

CI run
------

``.ci/run`` runs ``make lint elab test formal mutants``, one target after the other, with
``JOBS`` at the number of cores. ``make lint`` and ``make elab`` run one job per root and build,
``JOBS`` at a time, the whole design first. ``dv/bin/run_tests`` queues the first variant of
every build ahead of all other variants, so the seven builds of ``tb_top`` and ``tb_lockstep``
start together instead of one after another while other variants wait for them. At most
``JOBS / 2`` builds run at once, because Verilator compiles each with two processes, and three
quarters of ``JOBS`` variants run at once in all, so that simulations beside the last builds stay
well inside their wall-clock time-out. A build of ``tb_top`` spends most of its time compiling one
file of its generated C++, about 8 minutes of its 9-minute wall time at a load of 15 to 20.

The jobs whose files changed between commits ``8460212`` and ``b2c7f86`` were run at both
commits under ``nice`` at a load of 12 to 22, most of them at both commits at once, to look for
the cause of the longer ``.ci/run`` (28 min 31 s at ``8460212``, 53 min 6 s at ``2808098``).
Process time is the user time of the whole command.

=================================================== =========== ===========
Command                                             ``8460212`` ``b2c7f86``
=================================================== =========== ===========
``make lint``                                       78 s        79 s
``make elab``                                       132 s       133 s
Coder unit test, ten variants and their build       51 s        53 s
Mutant row 77, with its tree, model and build       47 s        48 s
Mutant row 80, the same                             18 s        19 s
``cabac_join`` alone through ``dv/bin/run_formal``  667 s       548 s
``cabac_miter`` variants and their build            64 s        66 s
Build of ``tb_top`` (7680, 8) and ``top.basic``     472 s       505 s
The other 19 variants of that build                 217 s       216 s
=================================================== =========== ===========

``cabac_join`` took 7 min 47 s of wall time at ``8460212`` and 4 min 41 s at ``b2c7f86``. The
19 variants ran after a second Verilator run of the same build, which found its objects up to
date. Each of them took the same wall time at both commits within 9 s. The other formal jobs,
the unit tests other than the coder's and the mutant rows outside the coder read no file that
changed. Not compared were the lockstep variants, the other four builds of ``tb_top`` and their
variants, and the other 15 mutant rows of the coder. No job was found that explains the
difference of the two ``.ci/run`` times.

With the runner before this change the first lockstep build ran alone while three workers
waited for it, and the second did the same, so two whole-design builds lay end to end before
any build of ``tb_top`` began. That order was the same at both commits. With the present
scheduling ``.ci/run`` passed once, on a clean clone at commit ``037aa7a`` with an empty HOME, in
64 min 9 s while three to seven layouts ran beside it, so its time on a quiet machine has not
been measured.

Coverage
--------

``make coverage`` builds every testbench that compiles RTL with Verilator's line and user
coverage (``--coverage-line --coverage-user``), runs each of its variants as ``make test``
does, and merges the coverage files of all variants with ``verilator_coverage``. The testbenches
``model_ffmpeg`` and ``regs_levels`` compile no RTL and are not run. Table
optimization is turned off in the coverage builds (``-fno-table``), so that no combinational
logic is replaced by a table computed at build time, whose lines would not be counted.
The time limit of a variant is raised to 90 minutes (``TEST_TIMEOUT``), because the coverage
builds take longer to build and to run.

The script reports lines, branches and user bins of every folder under ``rtl/`` (a unit, or
``common``, ``pkg`` and ``top``). A line is hit when a test has executed a statement on it in any
instance of its module. Branches are the two arms of every ``if`` and ``?:`` and every case item,
``default`` included. A cover group counts towards the unit named in it (``cg_rc_cap`` towards
``rc``). The hits of every line and branch are written to ``build/coverage/holes.txt`` and
annotated sources to ``build/coverage/annotated/``.

``TESTS`` selects variants as it does for ``make test``, for example
``TESTS='^top\.(errors|coder)$' make coverage``. The database of each variant stays in
``build/coverage/test/<variant>/coverage.dat``, and every report merges all the databases found
there, so runs of different selections add up. The report names the databases it merged.
Databases stay until ``build/coverage`` is removed, which must be done after the RTL or a
testbench changes, because an old database would be merged with the new ones.
``dv/bin/coverage --report`` repeats the report on the databases already written, without
running the tests again.

The script fails in each of these cases:

* A unit is below 90% of its lines or of its branches.
* A bin that no test hits is not listed in ``dv/coverage/exclusions.txt``, or a listed bin is
  hit or does not exist.
* A variant folder has no database, or its run log shows no pass and the variant is not excused
  as a known failure. The script judges the log with the functions of ``dv/bin/run_tests``, so
  the rule is that of `Known failures`_. The exit code of the simulation is not kept in the
  folder, so a later ``--report`` cannot check it, and only the run itself fails on it.
* A line of a database or of the exclusion list cannot be read. Each database is read before it
  is merged, because ``verilator_coverage`` skips lines that it cannot read.
* No database was written at all.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every line range and cover bin that the figures leave out,
each with its reason on the same line. The script fails on an entry without a reason, on an
excluded line that a test hits, on a line entry that matches no line or branch of a measured
file and on a listed bin that is hit or does not exist, so the list cannot go stale silently
when the RTL moves. Lines are excluded for these reasons:

* Constant functions that build a table during elaboration, which never run in simulation.
* Case items and branches whose only statement is ``return``. Verilator 5.052 places the count
  of such an item after the return, so it stays at 0 however often the item runs. These lines
  are not measured, and whether a test reaches them is not known from coverage.
* Case defaults that the state encoding or the callers of a function rule out, each with the
  argument in its entry.
* The arm of ``alr_cabac_emit`` for a carry with no zero among the new bits of a segment. The
  wide low after a segment of shift s stays below (low + range) x 2^s, at most 1,533 x 2^s,
  while a carry followed by s ones needs at least 2^(11+s) - 2^10. A segment without a shift
  adds nothing to low, so it cannot carry.
* Simulation-only code that feeds an assertion and can act only after the assertion has failed:
  the saturating arms of the R-channel wait in ``alr_fetch`` and of the start wait in
  ``alr_fd_sched``, and the tie check behind ``a_lowest_cost``, which never fires because
  ``best_index_r`` moves only to a strictly lower cost.

The bins of ``cg_fd_commit`` that are listed as unreachable follow from the run rule of
probability-based reconstruction. Runs of a block are sent in increasing rank, a later
candidate is run only when it is cheaper than every candidate before it, and the winner is the
last candidate run. Rank 0 therefore wins after exactly one run, and rank r above 0 after one
to r + 1 runs. A single run of a later winner is allowed, because candidate 0 is dropped when a
cheaper candidate replaces it while it still waits for the port (see Fine decision, Block
slots).

An entry can name the kind of branch it removes (``[if]``, ``[else]``, ``[case]``), so that the
other arm on the same line stays in the figures.

Reachable lines are not excluded. A reachable line that no test hits stays in the figures as a
hole (see `Holes`_).

Cover groups
~~~~~~~~~~~~

Each cover group sits in a small module that is bound to its unit (``bind``) and listed in the
unit's ``test.f`` and in that of ``tb_top``, so it samples in the unit test and in every
top-level case. The groups are read from the coverage database, because Verilator returns 0
from ``get_coverage()``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Group
     - Bound to
     - Bins
   * - ``cg_cd_neighbours``
     - ``alr_cd``
     - For each neighbour (A, B, C and D) of a macroblock leaving coarse decision: available,
       missing at the frame edge, or missing at a slice edge, each only with the matching
       ``avail`` flag
   * - ``cg_fd_commit``
     - ``alr_fd``
     - Winning candidate rank of an Intra 8x8 block by block position, and rank against the
       runs that reconstruction started for the block before its commit
   * - ``cg_fd_i16``
     - ``alr_fd``
     - The one Intra 16x16 candidate by quadrant
   * - ``cg_fd_pair``
     - ``alr_fd``
     - A macroblock entering the loop, first in its slice or not, against another macroblock
       still open in the loop (a slice edge inside the pair)
   * - ``cg_rc_cap``
     - ``alr_rc``
     - The first macroblock of a frame reduced by the byte cap, by row (first, second, later)
       and rate-control mode, and whether it starts a slice
   * - ``cg_se_pcm``
     - ``alr_se``
     - Macroblocks sent as I_PCM by place in the slice (first, last, middle, alone), at the left
       frame edge, and right after another converted macroblock
   * - ``cg_cabac_carry``
     - ``alr_cabac_pack``
     - Resolved outstanding runs by lead bit (a carry or not) and run length (0, 1, 2 to 7,
       8 to 31, 32 to 255, 256 and more)
   * - ``cg_nal_ring``
     - ``alr_nal``
     - Ring bursts with and without a wrap, a full ring, an abort and a reset while a burst
       waits for space, and an abort during ``cabac_zero_word`` padding
   * - ``cg_nal_padding``
     - ``alr_nal``
     - ``cabac_zero_word`` per frame (none, one, 2 to 15, 16 and more)
   * - ``cg_top_stop``
     - ``alr_top``
     - Busy or idle state of each of the ten units at the start of an abort and of a reset

Figures
~~~~~~~

The figures below were measured on 2026-12-22 by ``make coverage JOBS=4`` at commit
``9a8f000``, and the run passed. All 76 variants that compile RTL wrote a database, and all 76
databases were merged. 75 variants passed, and ``top.targets`` missed exactly its two listed
targets and was excused as a known failure. Every bin that no test hits is listed in
``dv/coverage/exclusions.txt`` with its reason.

``rtl/pkg`` and ``rtl/top`` hold no procedural code, so they have no lines of their own. The
bins column counts the bins of the unit's cover groups that a test hit, out of all its bins,
and among those not hit the bins that ``dv/coverage/exclusions.txt`` lists with a reason.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines hit
     - Branches hit
     - Bins hit (listed)
   * - ``cabac``
     - 1,208 of 1,209 (99.9%)
     - 347 of 349 (99.4%)
     - 20 of 20 (0 listed)
   * - ``cd``
     - 676 of 676 (100.0%)
     - 198 of 198 (100.0%)
     - 12 of 12 (0 listed)
   * - ``chroma``
     - 673 of 676 (99.6%)
     - 206 of 210 (98.1%)
     - no group
   * - ``common``
     - 31 of 31 (100.0%)
     - 18 of 18 (100.0%)
     - no group
   * - ``fd``
     - 820 of 820 (100.0%)
     - 303 of 303 (100.0%)
     - 48 of 66 (18 listed)
   * - ``fetch``
     - 286 of 286 (100.0%)
     - 114 of 114 (100.0%)
     - no group
   * - ``nal``
     - 493 of 493 (100.0%)
     - 201 of 202 (99.5%)
     - 10 of 10 (0 listed)
   * - ``nbr``
     - 52 of 52 (100.0%)
     - 20 of 20 (100.0%)
     - no group
   * - ``rc``
     - 293 of 293 (100.0%)
     - 107 of 108 (99.1%)
     - 14 of 14 (0 listed)
   * - ``rec``
     - 611 of 611 (100.0%)
     - 211 of 211 (100.0%)
     - no group
   * - ``regs``
     - 372 of 372 (100.0%)
     - 173 of 173 (100.0%)
     - no group
   * - ``se``
     - 1,146 of 1,146 (100.0%)
     - 374 of 374 (100.0%)
     - 8 of 8 (0 listed)
   * - ``top``
     - none
     - none
     - 61 of 62 (1 listed)
   * - All of ``rtl/``
     - 6,661 of 6,665 (99.9%)
     - 2,272 of 2,280 (99.6%)
     - 173 of 192 (19 listed)

Every unit is above the 90% target for lines and for branches, including when the points
described under `Holes`_ that only the lockstep variants hit are counted as holes.

Holes
~~~~~

The lines and branches below are not excluded, and no variant hits them. They stay in the
figures.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Lines
     - Case and reason
   * - ``cabac``
     - ``alr_cabac_emit.sv`` 191
     - Saturation of the bin count of a slice at 2^32 - 1, which no simulation can reach in its
       run time.
   * - ``cabac``
     - ``alr_cabac_emit.sv`` 202
     - Saturation of the pending-bit count of a mark at 2^32 - 8 (``PENDING_MAX``). It needs
       about 2^32 outstanding bits, which no simulation can reach in its run time.
   * - ``chroma``
     - ``alr_chroma_out.sv`` 82 and 85 to 87
     - Row writes that go on in ``WRITE_ROWS`` after the last coefficient word. In every test
       the reconstruction of both planes is complete before the last word is written. Whether
       the pipeline of ``alr_chroma`` allows a later reconstruction has not been worked out.
   * - ``nal``
     - ``alr_nal_hdr.sv`` 262
     - A raw header field while the escape stage is not ready. It is reachable under ring
       back-pressure, and the stall variants of ``nal`` do not produce it.
   * - ``rc``
     - ``alr_rc.sv`` 427
     - Saturation of the frame bit total. It needs 2^32 bits, which the macroblock limit keeps
       out of a frame (at most about 4.1 x 10^8 bits). The unit test would need a frame of
       about 65,000 macroblocks of 65,535 bits each.

Four groups of points are counted as hit only by the lockstep variants, and only in cycles
that carry no data:

* the corner filter of ``alr_fd_ref.sv`` lines 48 to 53 with an available corner and a missing
  top or left sample (``lockstep.default_1``, ``default_2``, ``default_6``, ``narrow_9`` and
  ``narrow_10``),
* the saturating macroblock bit count of ``alr_cabac_emit.sv`` line 435, 65,536 bits or more
  (``lockstep.narrow_10``),
* a logarithm input of 2^32 or more in ``alr_rc.sv`` line 76 (``lockstep.default_2``,
  ``default_3``, ``default_6`` and ``narrow_7`` to ``narrow_10``),
* the end state of ``alr_nal.sv`` line 186 while the escape stage is not ready
  (``lockstep.default_1``).

``tb_lockstep`` starts both copies of ``alr_top`` from random register contents, with a seed of
its own in each variant. Each of these variants was run again without coverage, with the same
seeds and a display on each arm. The ``alr_cabac_emit``, ``alr_rc`` and ``alr_nal`` arms ran
only while ``i_rst_n`` was low. The ``alr_fd_ref`` arms ran only before the first setup of
``alr_fd`` after reset, on the random start value of ``raw_r``, which is loaded only at a
setup, and never with ``i_valid`` high. A macroblock leaves ``alr_cd`` with corner D available
only when A and B are available too (checked by ``a_pos_range`` in ``alr_cd_decide``), so the
three arms are reachable only in such cycles. Without the lockstep databases the figures are
814 of 820 lines for ``fd`` (99.3%), and 346 of 349 branches for ``cabac`` (99.1%), 200 of 202
for ``nal`` (99.0%) and 106 of 108 for ``rc`` (98.1%).

Cover bins
~~~~~~~~~~

Every bin of the groups above that no test hits is printed by the script, and the script fails
unless the bin is listed in ``dv/coverage/exclusions.txt`` with its reason. The 16 bins of
``cg_fd_commit`` listed there as unreachable cannot be hit (see `Exclusions`_). In
``cg_top_stop``, idle ``alr_fetch`` at the start of an abort cannot be hit either, because an
abort is sampled in the first cycle of the flush and the ``o_busy`` of every part of
``alr_fetch`` holds ``i_flush``.

Busy ``alr_rc`` at the start of an abort is hit only by the two ``abort rc=N`` statements of
``top.stop_points``, twice in all. The bins of ``alr_rc`` busy at a reset and of ``alr_nbr``
busy at an abort are hit only by ``top.stop_points``, once each, and ``alr_nbr`` busy at a
reset only by ``top.errors``, once.

``top.stop_points`` also places 54 aborts and 28 resets at fixed cycles after the push of a
64x64 frame, from 20 to 11,000 cycles and most of them between 1,300 and 5,400, while
macroblocks pass through the units. ``alr_rc`` is idle in the first cycle of the flush at each
of those 54 aborts. The host tests the condition of ``abort at=N`` only between its service
steps, so the statement does not set the cycle of the flush exactly. The two ``abort rc=N``
statements abort byte-capped frames of 128x64 and 96x96 pixels, whose stream counts
``alr_rc`` needs because the frames have more than 16 macroblocks (``CAP_LAG``). A count that
enters the nine cap stages keeps ``alr_rc`` busy until it leaves them, and the CTRL write that
the host starts in the next cycle, with no idle cycles, begins the flush two cycles after its
setup phase, while the count is still in those stages. The testbench fails the case unless
``alr_rc`` is busy in the first cycle of each of these flushes.

``cg_fd_commit`` counts the runs of a block from its ``o_blk`` transfers until the commit of
the same tag and block. In ``loop.schedule`` it counts two commits of rank 1 after a single
run. Both are block 0 of macroblock 1 of ``smptebars_96x32_q22_w3_interlace``, once in the
timing pass and once in the stream. The block is set up while ``alr_rec`` holds its input for
the Intra 16x16 macroblock that ends the frame chained before it. Its candidate 0 waits in the
block slot behind the older block's runs, candidate 1 costs less and replaces it, and only
candidate 1 is sent. This is the documented case of the run rule, not a sampling fault, and the
reconstruction and coefficients of that macroblock match the model. The loop test prints every
block committed without a run of candidate 0, with its costs and runs. Rank 2 and rank 3 after
a single run are reachable the same way, when the port stays held until the cost of that
candidate, and are listed with the reachable bins that no test hits. In the run above rank 1
after one run is hit and none of the 18 listed bins of ``cg_fd_commit`` is.

Run time
~~~~~~~~

``make coverage JOBS=4`` took 24 min 12 s of wall time (1,452 s) at commit ``9a8f000`` on
2026-12-22, started under ``nice -n 5`` while other work shared the eight cores.
``dv/bin/run_tests`` then ran ``JOBS / 2`` variants side by side, so two at a time. The run
before it, at commit ``0b58ffd``, took 22 min 11 s (1,331 s) at a load of about 4 to 6 and
failed on the one bin of busy ``alr_rc`` at an abort, which no variant hit. In that run the
lockstep variants took the first 424 s, the other top-level variants the next 775 s and the
unit variants the last 129 s, builds included, and the report 3 s. Most of the time went into
the seven coverage builds of ``tb_top`` and ``tb_lockstep``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Build (MAX_WIDTH, READ_OUTSTANDING) and its first variant
     - Verilator and compiler wall time
   * - ``tb_top``, 7680 and 8, ``top.basic``
     - 232 s
   * - ``tb_top``, 1920 and 2, ``top.narrow``
     - 214 s
   * - ``tb_top``, 7680 and 4, ``top.errors``
     - 227 s
   * - ``tb_top``, 3840 and 3, ``top.width_3840``
     - 221 s
   * - ``tb_top``, 5760 and 5, ``top.outstanding_5``
     - 222 s
   * - ``tb_lockstep``, 7680 and 8, ``lockstep.default_1``
     - 187 s
   * - ``tb_lockstep``, 1920 and 2, ``lockstep.narrow_7``
     - 192 s

The earlier run of 2026-12-22, before the testbenches decided ``idr_pic_id`` from the report
statuses, took 36 min 8 s at ``JOBS=3``, one variant at a time, with ten variants stopping at
their first error. The run of 2026-12-21 took 1 h 42 min at a load of 15 to 21, when a
coverage build of ``tb_top`` took up to 18 minutes.

``make coverage`` cannot run inside ``.ci/run``. The last ``.ci/run`` on a clean clone (commit
2808098) took 53 min 6 s without it on a quiet machine, already above its 45-minute limit, and
the coverage run alone takes 24 minutes at ``JOBS=4``. It runs outside CI, like ``make pnr``.


Gate-level simulation
---------------------

``make gls`` simulates the synthesized netlist of a unit in Icarus against the unit's own RTL
test, outside CI. It prints the units of ``GLS_UNITS`` (``regs nal rc nbr fetch cd cabac
chroma fd se rec`` by default) and the units that have a setup in ``dv/bin/gls`` but are not in the list,
and runs these steps for each unit in its folder under ``build/gls/``:

#. ``make synth SYN_UNIT=<unit>`` produces the ASAP7 netlist, with ``MAX_WIDTH`` 1920 for
   ``alr_nbr`` and ``alr_fetch``. A finished netlist newer than every source of the unit is
   reused. ``GLS_SYNTH_<UNIT>=<folder>`` (for example ``GLS_SYNTH_TOP``) takes the netlist of a
   ``make synth`` run in another folder instead. A synthesis that has not finished there fails
   the unit.
#. The unit testbench is built with Verilator as ``make test`` builds it, together with the
   recorder ``dv/gls/gls_probe.sv``, which is bound to the unit and writes the value of every
   input and output port just before each rising clock edge. One variant of the test is run
   (for ``alr_top`` only the case ``single`` of ``top.basic``), and it must pass. The recorder
   keeps the number of cycles given for the unit in ``dv/bin/gls``, or the whole case where that
   number is 0 (``GLS_CYCLES`` overrides it).
#. The netlist runs in Icarus with the cell models ``*RVT*.v`` and ``empty.v`` of the ASAP7
   platform and the memory models of ``dv/gls/fakeram.v``. ``dv/gls/gls_replay.sv`` applies the
   recorded inputs at each falling edge and compares the outputs just before the next rising
   edge.
#. Where the replay leaves payload unknown (see below), or for every unit with
   ``GLS_SEEDED=1``, the netlist is replayed twice more from random flop and memory contents
   (seeds 1 and 2, ``GLS_SEEDS``).

Nothing in the netlist, the cell models or the memory models has an initial value, so every
flop output and every memory word is X at time 0. The replay fails when no output bit is X
before the first clock edge, and it starts comparing in the first cycle in which the recorded
reset is released. From then on every control output must be known and equal to the RTL in
every cycle. Control outputs are the outputs of one bit that are not a field of a payload
(valids, readys, ``o_idle``, ``o_busy``, ``o_flush``, ``o_irq`` and the like). The replay also
reports the first cycle in which every control output is known, which is the first clock edge
inside reset in every run below.

A payload output is compared only while its valid is high. These outputs are payload:

* ``o_x`` and ``o_x_field`` where ``o_x_valid`` exists (``o_cap`` with ``o_cap_valid``,
  ``o_rb_addr`` with ``o_rb_valid``, ``o_nbr_wr_data`` with ``o_nbr_wr_valid``);
* the fields of an AXI address or write data channel (``o_araddr`` with ``o_arvalid``,
  ``o_wlast`` with ``o_wvalid``);
* ``o_fd_syntax`` with ``o_fd_data_valid``.

The written tag of ``o_done`` in ``alr_rec`` (bits 1 and 0) is compared only while the written
flag of the same word (bit 2) is also high, because ``alr_fd`` and ``tb_rec`` read it only then.
``alr_rec`` loads it from an entry that need not hold a block yet whenever it reports a commit.

Any other wider output must equal the RTL wherever it is known. It can be X where the RTL held
a random value, because the RTL test starts from random register contents and the netlist from
X, and the replay counts those cycles.

A payload bit that is X while its valid is high does not fail the replay from X by itself. The
replay lists every such bit, and the unit then passes only if both replays from random contents
have every control and payload bit known and equal to the RTL in every compared cycle. The
models of these replays (``dv/gls/gls_seeded.v``) replace the platform's flops with flops that
start from a random value, and the memory models fill every word at random. Wider outputs
without a valid are not compared there, because the RTL started from other random contents. A
register that is read before it is written gives values that differ from the RTL's own random
start, so it still fails the unit. This was tried once on an earlier ``alr_nal`` netlist, in
which the bin count of the picture (``frame_bins_r``) had no reset. With the input of the buffer
that carries ``first_in_frame_r`` to its adders tied low, so that the first slice of a picture
also added the old contents, the replay with seed 1 of the first 10,000 cycles of ``nal.stall``
differed from the RTL in 247,853 compared bits from cycle 145 and failed. The cell models give X
at the output of a cell whose inputs carry an X bit and its inverse even where the two cancel,
and a comparator built from such cells can give X for an X input bit even where a known higher
bit decides (see `X pessimism in alr_chroma`_).

A testbench that holds a second copy of the unit, one on a gated clock and one on the free
clock (``tb_nal``, ``tb_nbr``, ``tb_fetch``, ``tb_cd``, ``tb_se`` and ``tb_chroma``), also binds
the recorder to it, so the recorder writes only for the instance named in ``dv/bin/gls``. In
``tb_cd``, ``tb_se``, ``tb_cabac``, ``tb_rec`` and ``tb_loop`` that instance runs on a gated
clock, and the recorder writes one vector for each edge of that clock, which is every edge the
unit sees.

``alr_fd`` has no testbench of its own. It is recorded in the loop test (``tb_loop``, instance
``u_fd``), which holds it together with ``alr_rec``, and its netlist is replayed alone against
the vectors of its own ports. ``alr_rec`` is recorded in its own test (``tb_rec``).

The memory models write on ``ce_in`` and ``we_in``, return the addressed word one cycle after a
read, hold it while the macro is idle, and return X after a write cycle. An X on the address or
the write enable in an enabled cycle fills the whole memory with X. The models that come with
the platform OR the write data into the stored word, so they are not used.

A unit fails when its netlist is missing or its synthesis has not finished or fails, when a
build fails, when a simulation ends without a verdict or with a nonzero exit status, and when
a step runs past ``GLS_TIMEOUT`` (3,600 s by default). A unit name without a setup fails too.

Gate-level results
~~~~~~~~~~~~~~~~~~

Results of ``make gls``. The netlists of ``alr_regs``, ``alr_fetch`` and ``alr_cabac`` were
synthesized from the present RTL for these runs, and that of ``alr_nal`` from the RTL before
``alr_regs`` registered the read pointer move on which ``alr_nal`` now wakes. The netlist of the
present ``alr_nal`` (31,928 cells) was replayed only over the first 40,000 cycles of ``nal.stall``,
from X and from two random contents, and passed with no mismatch and no unknown payload. These
four units were run with ``GLS_SEEDED=1``, so they were also replayed from random contents.
``alr_nal`` and ``alr_fetch`` were run over their whole case with ``GLS_CYCLES=0``. The rows of
the other units come from earlier runs, whose netlists were synthesized from RTL that has not
changed since in anything synthesis reads. A run of fewer cycles than its case replays the first
cycles of the case, through reset.
``alr_cd``, ``alr_fd``, ``alr_se``, ``alr_rec`` and ``alr_cabac`` are recorded on their gated
clock, so their cycles are edges of that clock. In every unit below, the first clock edge, which
falls inside reset, makes every control output known, and every control output stays known and
equal to the RTL in every cycle after reset. Each of these netlists therefore leaves reset from
X with every control output known.

.. list-table::
   :header-rows: 1
   :widths: 12 12 16 14 46

   * - Unit
     - Cells
     - Case
     - Cycles replayed
     - Result
   * - ``alr_regs``
     - 19,126
     - ``regs.max_width_7680``
     - 35,178, the whole case
     - Pass. 1,215 of 1,249 output bits X before the first edge. No mismatch, and no payload bit
       unknown while its valid is high. 2,239 cycles have X bits on a wider output without a
       valid of its own. Both replays from random contents pass too.
   * - ``alr_rc``
     - 22,481
     - ``rc.default``
     - 17,731, the whole case
     - Pass. 158 of 163 output bits X before the first edge. No mismatch in 6,147 chroma and
       6,149 fine decision transfers. 5 cycles have X bits on a wider output without a valid of
       its own.
   * - ``alr_nbr``
     - 1,548 (3 memory macros)
     - ``nbr.w1920``
     - 4,528, the whole case
     - Pass. 398 of 403 output bits X before the first edge. No mismatch in 1,585, 1,702 and
       1,566 cycles with the read data valid of ``alr_cd``, ``alr_chroma`` and ``alr_fd``
       high, which include every read after the flushes and resets of the test.
   * - ``alr_fetch``
     - 21,690 (24 memory macros)
     - ``fetch.w1920``
     - 303,566, the whole case
     - Pass. 442 of 471 output bits X before the first edge. No mismatch and no unknown payload
       in 20,074 read requests, 295 row transfers and 411,600 cycles with row buffer read data,
       across one flush and one reset under traffic. Both replays from random contents pass
       too.
   * - ``alr_nal``
     - 31,875
     - ``nal.stall``
     - 491,176, the whole case
     - Pass. 341 of 362 output bits X before the first edge. No mismatch and no unknown payload
       in 142,384 ``o_cap`` transfers, 504 write bursts with 7,132 data beats and 50 frame
       reports, across five flushes and two resets. Both replays from random contents pass too.
   * - ``alr_cd``
     - 84,913
     - ``cd.default``
     - 10,000 of 47,458
     - Pass. 194 of 198 output bits X before the first edge. No mismatch and no unknown
       payload in 286 macroblock results, 188 neighbour requests and 4,608 row buffer
       requests.
   * - ``alr_cabac``
     - 151,511 (8 memory macros)
     - ``cabac.stall``
     - 19,641, the whole case
     - Pass. 172 of 172 output bits X before the first edge. No mismatch and no unknown
       payload in any of the 19,636 cycles compared after reset. Both replays from random
       contents pass too.
   * - ``alr_chroma``
     - 209,921
     - ``chroma.default``
     - 15,100, the whole case
     - Pass. 481 of 504 output bits X before the first edge. No mismatch in 5,895 coefficient
       writes, 2,944 reconstruction writes, 367 neighbour writes and 368 info words. From cycle
       168 ``o_coef_wr_data``, ``o_recon_wr_data``, ``o_nbr_wr_data`` and ``o_info`` are X in
       68 cycles while their valid is high, every bit of them in some of these cycles (see
       `X pessimism in alr_chroma`_). Both replays from random contents have every control and
       payload bit known and equal to the RTL in all 15,096 compared cycles.
   * - ``alr_fd``
     - 166,870
     - ``loop.default``
     - 17,955, the whole case
     - Pass. 1,211 of 1,212 output bits X before the first edge. No mismatch and no unknown
       payload in 3,547 blocks taken by ``alr_rec``, 8,567 row buffer requests, 460 neighbour
       requests and 527 info words.
   * - ``alr_se``
     - 516,256 (2 memory macros)
     - ``se.default``
     - 2,000 of 127,915
     - Pass. 254 of 255 output bits X before the first edge. No mismatch and no unknown
       payload in 1,942 regular and 633 bypass transfers.
   * - ``alr_rec``
     - 530,649
     - ``rec.default``
     - 400 of 18,613
     - Pass. 596 of 597 output bits X before the first edge. No mismatch in 54 done words,
       386 coefficient writes, 386 reconstruction writes and 13 neighbour writes. From cycle
       14 bits of ``o_done``, ``o_coef_wr_data``, ``o_recon_wr_data`` and ``o_nbr_wr_data`` are
       X in 309 cycles while their valid is high (see `X pessimism in alr_rec`_). Both replays
       from random contents have every control and payload bit known and equal to the RTL in
       all 396 compared cycles.

Icarus run time and peak memory of the replays above. The rows of ``alr_nal`` and ``alr_fetch`` were
measured at a load of 4 to 13 on the machine's eight cores, beside a whole-design synthesis, that of
``alr_regs`` at nice level 10 under a load of 15 to 21 beside top-level tests and layouts of other
blocks, that of ``alr_cabac`` at a load of 2 to 6 beside two whole-design syntheses and the test
suite, and the others while other builds and layouts kept the load at 8 to 25.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 12 12 38

   * - Unit
     - Compile
     - Load
     - Replay
     - Memory
     - Replay rate
   * - ``alr_regs``
     - 9 s
     - 10 s
     - 926 s
     - 75 MB
     - 38 cycles/s, and 494 s and 406 s with 84 MB for the two replays from random contents
   * - ``alr_rc``
     - 3 s
     - 2 s
     - 66 s
     - 85 MB
     - 269 cycles/s
   * - ``alr_nbr``
     - under 1 s
     - under 1 s
     - 11 s
     - 20 MB
     - 412 cycles/s
   * - ``alr_fetch``
     - 1 s
     - 1 s
     - 1,122 s
     - 82 MB
     - 271 cycles/s, and 887 s and 929 s with 91 MB for the two replays from random contents
   * - ``alr_nal``
     - 2 s
     - 1 s
     - 881 s
     - 114 MB
     - 558 cycles/s, and 674 s and 671 s with 134 MB for the two replays from random contents
   * - ``alr_cd``
     - 10 s
     - 7 s
     - 1,011 s
     - 310 MB
     - 9.9 cycles/s
   * - ``alr_cabac``
     - 83 s
     - 16 s
     - 813 s
     - 529 MB
     - 24 cycles/s, and 584 s and 530 s with 582 MB for the two replays from random contents
   * - ``alr_chroma``
     - 38 s
     - 27 s
     - 945 s
     - 771 MB
     - 16 cycles/s, and 584 s and 555 s with 825 MB for the two replays from random contents
   * - ``alr_fd``
     - 43 s
     - 39 s
     - 5,881 s
     - 590 MB
     - 3.1 cycles/s
   * - ``alr_se``
     - 155 s
     - 118 s
     - 1,122 s
     - 1,753 MB
     - 1.8 cycles/s
   * - ``alr_rec``
     - 49 s
     - 41 s
     - 142 s
     - 1,941 MB
     - 2.8 cycles/s, and 192 s and 197 s with 2,069 MB for the two replays from random contents

X pessimism in alr_chroma
~~~~~~~~~~~~~~~~~~~~~~~~~

The mode decision of ``alr_chroma_sad`` adds an unavailable flag above the SAD of each mode that
needs a missing neighbour, so such a mode cannot win whatever its SAD. In ``chroma.default`` the
macroblock whose mode is decided in cycle 153 has its top neighbour but neither its left nor its
top-left one. Its plane prediction is computed from neighbour samples that hold no value yet, so
two samples of ``plane_r`` are X from cycle 147 and so is the SAD of the plane mode. The flag
keeps the plane cost above the vertical one, but the comparators of the netlist give X, and bit
1 of the chosen mode (``o_mode`` of ``alr_chroma_sad``) is X from cycle 153. That bit chooses
between DC and vertical prediction, so from cycle 168 the outputs formed from the prediction
are X while their valid is high. Both replays from random contents give every one of them known
and equal to the RTL.

X pessimism in alr_rec
~~~~~~~~~~~~~~~~~~~~~~

In ``rec.default`` every input of ``alr_rec`` is known from the release of reset, and the first
block enters in the first cycle after it. The coefficients that leave ``alr_rec_fwd``
(``o_coef``) are known in the next cycle and X in many later cycles of the replay from X, while
the source and prediction at its inputs stay known. The X passes through quantization,
dequantization and the inverse transform to ``o_coef_wr_data``, ``o_recon_wr_data`` and
``o_nbr_wr_data``, and to the nonzero flag and the right and bottom samples of ``o_done``, from
cycle 14. The cell inside ``alr_rec_fwd`` that lets the X through has not been traced. Both
replays from random contents give every one of these bits known and equal to the RTL, so no
register that is read before it is written reaches them.

Not simulated
~~~~~~~~~~~~~

``alr_top`` has not been simulated at gate level, because Icarus cannot compile its netlist on
this machine. ``make gls GLS_UNITS=top GLS_SYNTH_TOP=<folder>`` takes the netlist of a finished
``make synth`` of ``alr_top`` at MAX_WIDTH 7680 and READ_OUTSTANDING 8. It runs the case
``single`` of ``top.basic`` alone in the RTL and replays its first 6,000 cycles, which hold the
reset, the register writes and the whole first frame (64x64 at QP 22) up to its interrupt and
report. With the netlist of the RTL of commit f1b2d1a (1,772,734 cells and 108 memory macros)
the RTL run passed and recorded its vectors, and the Icarus compiler stopped with
``std::bad_alloc`` under an address-space limit of 12 GiB (``prlimit --as``). Under a limit of 16 GiB it stopped the same
way after 99 s with a peak resident size of 16.0 GB. The compiler needs 1.50 GB for the
147,788 cells of ``alr_cabac``, about 10 KB a cell, which gives about 18 GB for the whole
design, and the replay itself would need about 6.4 GB at the 3.5 KB a cell of ``alr_cabac``.
At the replay rates in the table above the 6,000 cycles would take from about 20 minutes, with
each unit weighted by its clock-enable duty over the case in the RTL (``alr_se`` 26%,
``alr_cabac`` 27%, the others 1% to 12%), to about 2.4 hours with every unit at its own rate in
every cycle. The requirement that the synthesized netlist passes a top-level test is therefore
not met, and the requirement that it leaves reset from X with every control output known is met
only for the units above, one case each.

Three replays stop before the end of their case, because Icarus ran these netlists at 1.8 to 9.9
cycles a second. At the rates in the table above the whole case would take about 80 minutes for
``alr_cd`` (47,458 cycles), 2 hours for ``alr_rec`` (18,613) and 20 hours for ``alr_se``
(127,915). A whole-case replay of ``cd.default`` was started at the lowest scheduling priority
and stopped after about 70 minutes without a verdict, because the load on the machine left it
too little time to finish. Without ``GLS_CYCLES=0``, ``make gls`` replays the first 10,000 cycles
of ``fetch.w1920`` and the first 40,000 of ``nal.stall``, and both passed on the netlists above.

``alr_rc``, ``alr_nbr``, ``alr_cd``, ``alr_chroma``, ``alr_fd``, ``alr_se`` and ``alr_rec`` were
not run again at this revision. ``alr_rc``, ``alr_nbr``, ``alr_cd``, ``alr_fd`` and ``alr_se``
passed from X and have not been replayed from random contents.
