Timing
======

The design is synthesized with the OpenROAD flow scripts for the ASAP7 PDK and timed with
OpenSTA at the slow corner (``CORNER = WC``) before placement. ``make synth`` synthesizes
``alr_top`` as one block with MAX_WIDTH 7680 and READ_OUTSTANDING 8, which ``syn/config.mk``
passes to the top level.
``make synth SYN_UNIT=<unit>`` synthesizes one unit from ``rtl/<unit>/files.f`` in the same way.
Both read ``syn/config.mk`` and ``syn/constraint.sdc``, and the RAM wrappers are built from ASAP7
fakeram macros (``ALR_ASAP7`` is defined).

Synthesis is hierarchical. Every module above 1,000 NAND2 equivalents keeps its own module in the
netlist, so each unit of ``alr_top`` appears under its instance name (``u_cd``, ``u_se``, and so
on). Smaller modules, such as the clock gates and most FIFOs, are flattened into their parent.

Running
-------

The target writes into ``synth/<unit>/`` of the build folder and prints a summary of the timing
report. The report itself is ``sta_wc.txt`` and the cell statistics are
``reports/asap7/alr_<unit>/base/synth_stat.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Summary line
     - Meaning
   * - ``worst slack max``
     - Worst setup slack of the design, in picoseconds
   * - ``block NAME endpoints N failing F``
     - Worst setup path into the instance ``NAME`` of the top level, the number of its timed
       endpoints and the number of those with negative slack
   * - ``path RANK``
     - One of the ten endpoints with the least setup slack, with the startpoint of its worst
       path
   * - ``macro TYPE COUNT``
     - Memory macros of one type in the netlist
   * - ``ram INSTANCE TYPE COUNT``
     - Memory macros inside one RAM wrapper instance
   * - a count followed by ``cells``
     - Cell count of the whole hierarchy, macros included

An endpoint belongs to the top-level instance whose hierarchy contains it. Output ports and the
registers and clock gates of the top level itself are listed under the design name. The script
fails if an endpoint has no numeric slack, or if the worst slack over all blocks differs from the
worst slack of the design.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``i_clk``
     - 1,876 ps (533 MHz), ideal
   * - Clock uncertainty
     - 40 ps
   * - Input delay on every input but ``i_clk``
     - 562.8 ps maximum (30% of the period), 20 ps minimum, from the clock pin of a register
   * - Output delay on every output
     - 562.8 ps maximum, 20 ps minimum, from the clock pin of a register
   * - Libraries
     - ASAP7 RVT at the slow corner (NLDM) and the fakeram macros
   * - Wire load
     - None, so a net carries only the capacitance of its pins

The port delays are given with ``-reference_pin`` on the clock pin of one register of the block,
the first that OpenSTA lists. The registers that drive the inputs and capture the outputs in the
neighbouring blocks sit on the same clock tree, so their edge reaches the port one insertion delay
after the clock source. Before layout the clock is ideal and the reference is the clock edge
itself, so synthesis times the ports exactly as with plain delays. From clock tree synthesis on,
the reference moves with the propagated clock at each corner, and an input no longer arrives
ahead of the clock of the register that captures it. The 20 ps minimum stays under the
clock-to-output delay of a register at the fast corner.

Because the clock is ideal, the gated clock of each unit reaches its registers with no delay. The
enable of each clock gate (``ICGx1_ASAP7_75t_R``) is timed against the clock edge as a setup
check.

Exceptions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Exception
     - Where
     - Reason
   * - ``set_false_path -from [get_ports i_rst_n]``
     - ``syn/sta.tcl``
     - The reset net is buffered during placement. Before that it drives every control register
       through one unbuffered net, and its delay says nothing about the placed design. The SDC
       given to the flow has no exception, so placement times the reset.

There is no multicycle path and no other false path.

Whole design
------------

``make synth`` of ``alr_top`` at MAX_WIDTH 7680 and READ_OUTSTANDING 8 was run on the RTL of
commit dd49c99. Since then only the read pointer move register of ``alr_regs``, on which
``alr_nal`` wakes, has changed in the design, and the whole design has not been synthesized
again. The memory of the flow was capped at 16 GB by ``prlimit --as`` and the run was at nice
level 5 on the shared eight-core machine under a load of 2 to 6, beside a second
whole-design synthesis, the test suite, a gate-level run and a run of ``.ci/run``. Synthesis took
2 hours 10 minutes, most of it in the mapping by ABC, which handles the kept modules one at a
time, with a peak of 5.7 GB. The timing report took 3 minutes.

======================================= ==============================
Figure                                  Value
======================================= ==============================
Cells, macros included                  1,775,496
Area                                    365,178 µm²
``fakeram_256x128``                     98
``fakeram7_256x32``                     10
Clock gates (``ICGx1_ASAP7_75t_R``)     10
======================================= ==============================

The period is met on every endpoint, with +78.0 ps at worst in ``alr_rec``. The ten worst
endpoints all lie in ``alr_rec``. In ``alr_cabac`` the worst path stays inside the range stage
(+127.4 ps). An OpenSTA query of the same netlist gives +216.1 ps as the worst path into the
stage 1 window, from the valid flag of the front's head register through the lane select and
the context read. The hold slack before the clock tree is built is -16.6 ps at worst, on a path
from an input port with 20 ps of minimum delay, and is not judged (see Not run).

For a unit whose own module is small enough to be flattened (``alr_cd``, ``alr_fetch``,
``alr_nbr`` and ``alr_se``), the report lists its kept submodules, and the table gives the worst
of them.

============== ============ ===================================================================
Unit           Worst setup  Worst path
               slack (ps)
============== ============ ===================================================================
``alr_rec``    +78.0        ``u_rec/u_inv/row_out_r[0][264]`` to ``u_rec/u_inv/col_out_r[1][285]``
``alr_regs``   +118.1       ``i_pwdata[1]`` to ``u_regs/value_ok_r``
``alr_cabac``  +127.4       ``u_cabac/u_hpc.u_range/g_path[0].g_lane[0].unit_in[6]`` to
                            ``unit_in[7]`` of the same lane
``alr_se``     +135.0       ``u_se.u_read/o_item`` to ``u_se.u_prep/one_attr_r``
``alr_chroma`` +189.0       ``u_chroma/u_dc/o_forward_valid`` to ``u_chroma/u_quant/product_r``
``alr_fetch``  +289.8       ``u_fetch.u_rowbuf/s2_valid_r[0]`` to a row buffer macro address
``alr_fd``     +346.8       ``u_fd/u_ref/valid_r[1]`` to ``u_fd/u_satd/row1_r``
``alr_top``    +411.8       ``u_regs/size_mbs_r[6]`` to the output ``o_pslverr``
``alr_rc``     +419.8       ``u_cabac/u_emit/desc_final_r[1]`` to ``u_rc/row_sum_r[31]``
``alr_nal``    +449.8       a read word of the ``u_cabac/u_hold`` RAM to ``u_nal/mbs_term_r[23]``
``alr_cd``     +624.9       to ``u_cd.u_load/request_line_r[3]``
``alr_nbr``    +640.3       ``u_fd/u_fetch/load_above_r`` to ``u_nbr.u_luma/u_ram/read_bank_r``
============== ============ ===================================================================

The clock gates sit in ``alr_top`` itself. A second OpenSTA run on the same netlist, which
read the slack of every gate enable pin and every output port, gives +525.0 ps at the worst gate
enable (``g_gate[4]``, the gate of ``alr_rec``, from ``u_fd/u_fetch/load_above_r``), so every
path into a gate enable, from one unit's valid or ready into another unit's gate included, meets
the period with at least that slack. The worst output is ``o_pslverr`` (+411.8 ps) and the next
``o_prdata[15]`` (+702.4 ps).

==== ============ ================================================ ==============================================
Rank Slack (ps)   Startpoint                                       Endpoint
==== ============ ================================================ ==============================================
1    +78.0        ``u_rec/u_inv/row_out_r[0][264]``                ``u_rec/u_inv/col_out_r[1][285]``
2    +84.2        ``u_rec/u_fwd/small_r``                          ``u_rec/u_fwd/o_coef[255]``
3    +90.2        ``u_rec/inject_quad_r[0]``                       ``u_rec/u_dequant/o_deq[161]``
4    +94.4        ``u_rec/u_inv/row_out_r[0][264]``                ``u_rec/u_inv/col_out_r[1][310]``
5    +97.7        ``u_rec/u_inv/row_out_r[1][731]``                ``u_rec/u_inv/col_out_r[0][675]``
6    +98.8        ``u_rec/u_fwd/row_four_r[0][110]``               ``u_rec/u_fwd/o_coef[975]``
7    +101.2       ``u_rec/u_fwd/small_r``                          ``u_rec/u_fwd/o_coef[991]``
8    +102.7       ``u_rec/u_inv/row_out_r[1][755]``                ``u_rec/u_inv/col_out_r[0][467]``
9    +103.0       ``u_rec/u_fwd/small_r``                          ``u_rec/u_fwd/o_coef[269]``
10   +103.4       ``u_rec/u_fwd/row_a_r[1][237]``                  ``u_rec/u_fwd/o_coef[223]``
==== ============ ================================================ ==============================================

Memories
--------

``alr_ram_sp`` tiles each RAM with 256-word macros of the narrowest width that holds a slice of
its word (32, 64 or 128 bits). Words are padded to a whole number of macros, and a RAM that is
not a multiple of 256 words leaves the top of its last bank unused. At MAX_WIDTH 7680 the design
holds 100 macros.

=================================== ==================== =================== =====
RAM wrapper instance                Words x bits         Macro               Count
=================================== ==================== =================== =====
``u_fetch.u_rowbuf``                4 banks, 5,760 x 128 ``fakeram_256x128`` 92
``u_nbr.u_luma``                    480 x 137            ``fakeram_256x128`` 4
``u_nbr.u_chroma``                  480 x 128            ``fakeram_256x128`` 2
``u_se.u_read`` (top-row syntax)    480 x 17             ``fakeram7_256x32`` 2
=================================== ==================== =================== =====

``fakeram_256x64`` is listed in ``syn/config.mk`` for narrower words but is not used at
MAX_WIDTH 7680. Every other array is built from flops. The flow refuses an inferred memory
above 4,096 bits, and ``make synth`` of ``alr_top`` passed that check with 194 inferred
memories. The largest are exactly 4,096 bits: the six luma slots of the coefficient buffer in
``alr_se_coef_buf`` (32 x 128 each), the source rows of ``alr_cd_load`` and the context
initialization table of ``alr_cabac_init_rom``.

Units alone
-----------

A unit synthesized alone sees its ports through the input and output delays above, so a path
from an input port to an output port has 710.4 ps for its logic. In ``alr_top`` the same path
runs between registers of two units. The figures below are measured with
``make synth SYN_UNIT=<unit>``. The cell count includes the memory macros.

=============== ======== ============ ============ ================================================
Unit            Cells    Area (µm²)   Worst setup  Worst path
                                      slack (ps)
=============== ======== ============ ============ ================================================
``alr_regs``    19,126   2,579        +298.7       ``i_pwdata[0]`` to ``value_ok_r``
``alr_fetch``   39,506   130,845      +77.4        ``i_chroma_rb_addr[13]`` to
                                                   ``o_chroma_rb_ready`` through the row buffer
                                                   arbiter
``alr_cd``      84,913   10,931       +329.2       ``u_blkprep/blk_r[0]`` to ``o_busy``
``alr_fd``      166,870  22,311       +169.4       ``i_coef_slot_free[3]`` to ``o_busy``
``alr_rec``     530,649  66,068       +73.5        ``u_fwd/row_a_r`` through the last row level and
                                                   the column transform to ``u_fwd/o_coef``
``alr_chroma``  209,921  26,023       +77.0        ``u_dc/o_forward_valid`` through the quantizer
                                                   input select and multiply
                                                   (``u_quant/product_r``)
``alr_nbr``     2,196    8,544        +287.2       ``i_cd_req[25]`` to ``o_luma_wr_ready``
``alr_nal``     31,928   4,328        +206.5       ``i_out_item[126]`` to ``o_busy`` through the
                                                   slice start decode
``alr_cabac``   151,511  21,391       +40.7        ``i_reg_entries`` through the lane select
                                                   and the context read into the entries of
                                                   ``u_hpc.u_window``
=============== ======== ============ ============ ================================================

The ``alr_cd``, ``alr_fd`` and ``alr_rec`` rows are the present RTL, with ``release_r`` out of the
clock enable of ``alr_cd``, ``prev_flag`` and ``rem_mode`` out of the luma record, and the stage 1
rows of each transform size of ``alr_rec`` in registers of their own. The three runs were made one
after the other at nice level 10 with ``JOBS=2`` and the memory of the flow capped at 10 GB by
``prlimit --as``, on a shared eight-core machine under a load of about 20. Synthesis of ``alr_rec``
took 51 minutes with a peak of 2.3 GB, and those of ``alr_cd`` and ``alr_fd`` 5 and 6 minutes. In
``alr_rec`` the worst path from an input port runs from ``i_blk`` through the residual and two row
levels of stage 1 into ``u_fwd/row_a_r`` and has +74.5 ps. In ``alr_cd`` the worst path into a
register runs from ``i_rb_data`` to the source row sums (``u_load/sum_right_r``) and has +490.6 ps.
``alr_fd`` had 165,864 cells and +139.9 ps on the same path before the luma record changed.

The ``alr_regs``, ``alr_fetch``, ``alr_nal`` and ``alr_cabac`` rows are the present RTL. The
``alr_fetch`` run was made at nice level 5, beside a whole-design synthesis and the layout of
``alr_regs``, under a load of 8 to 12, and took 1.5 minutes. The ``alr_cabac`` run, at normal
priority beside two whole-design syntheses and the test suite, took 10 minutes. The ``alr_nal``
and ``alr_regs`` runs were made one after the other at nice level 10, beside unit tests and
layouts of other blocks, under a load of 9 to 12, and took 2 and 2.5 minutes. In ``alr_fetch``
and ``alr_nal`` no input reaches ``o_busy`` through more than a handshake or decode of a few
gates. ``alr_nal`` wakes on the registered read pointer move of ``alr_regs``, so it has no path
from ``i_ring_rdptr`` to ``o_busy``, and the path from ``i_ring_rdptr_moved`` to ``o_busy`` has
+406.0 ps. ``alr_cabac`` gives stage 3 its clock from the state of stage 3 alone.

The other units were timed alone by the same target on earlier RTL. ``alr_se`` with the run-long
wait +147.4 ps (518,037 cells), and ``alr_rc`` +47.1 ps (``i_bits`` to ``total_r``). The
``alr_chroma`` row is the unit with its reconstruction rows. Its worst path did not change, but its
slack fell from +144.7 ps, and the cause has not been traced.

In ``alr_regs`` the idle flags of the units are registered before STATUS.BUSY, so no path runs
from ``i_unit_idle`` to ``o_prdata``. The worst path is the compare of a written RING_RDPTR value
with RING_SIZE in the setup phase. Its slack was +118.3 ps in the run before the read pointer
move was added, although its logic has not changed. The register of ``o_ring_rdptr_moved`` has
+607.0 ps.

Pipelining for timing
---------------------

Stage 1 of ``alr_rec_fwd`` writes the rows of an 8x8 block and those of an Intra 16x16
quadrant into two registers, and only the register of the block's size loads. The select by
transform size then sits in stage 2. With one register for both sizes the select lay between
the input port and the register. On that RTL, which also predates the six multipliers shared
by both sizes, the unit missed the period by 1.1 ps there (533,492 cells). The change adds no
cycle.

``alr_chroma_dequant`` registers the selected AC levels and their position and multiplies from
that register in the next cycle. Before the change, the select by ``back_position_r`` drove all
32 dequantizer lanes through a chain of 17 buffers and the multiply behind it missed the period
by 123.3 ps. The inverse path is one cycle longer, and a macroblock still leaves the chroma loop
in 31 cycles (38 in a frame one macroblock wide) against its budget of 48.

``alr_se`` splits its item FIFO bitwise over two ``alr_fifo`` instances of half the width,
pushed and popped together, because the single 6,384-bit array was refused by synthesis.

Layout
------

Blocks are placed and routed by ``make pnr``, which runs the stock flow of the OpenROAD flow
scripts from synthesis to the final report on one block at a time. It reads the same
``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``. ``make pnr PNR_UNIT=<name>`` lays
out ``alr_<name>`` into ``pnr/<name>/`` of the build folder. Without ``PNR_UNIT`` the target runs
every block of ``PNR_UNITS`` in the Makefile one after another and fails if any of them fails.
Every run is timed at the slow corner (WC, SS at 0.63 V and 100 °C) and the fast corner (BC, FF at
0.77 V and 25 °C). The flow repairs setup and hold at both corners after clock tree synthesis and
again after global routing, and the clock is propagated from clock tree synthesis on. The port
delays then follow the insertion delay of the clock tree at each corner (see Constraints).

After the flow's own final report, ``syn/pnr_report.tcl`` (the flow's ``POST_FINAL_REPORT_TCL``
hook) writes ``6_layout.rpt``. It holds the worst slack, the total negative slack and the number
of failing endpoints for setup and hold at each corner, because the flow's report merges the
corners into one figure. It also holds the cell count without fill and tap cells, and the number
of signal nets that connect two or more pins and have no wire. ``syn/pnr_table.py`` then collects
that file, the area and utilization of ``6_report.log``, the last violation count of the detailed
router in ``5_2_route.log`` and the WC power of ``6_finish.rpt`` into one table. A missing report
or line fails the target, and so does a block with an unrouted net, a router DRC violation or a
negative slack.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Clock and port delays
     - ``syn/constraint.sdc`` as in Constraints above, with no exception, so the reset net is
       timed after it is buffered
   * - ``CORE_UTILIZATION``
     - 40%, 35% for ``alr_fetch``
   * - ``PLACE_DENSITY``
     - 0.55
   * - ``SKIP_LAST_GASP``
     - 1, 0 for the bin window of ``alr_cabac_hpc``
   * - Routing layers
     - M2 to M7, clock nets from M4 (platform defaults)
   * - Pins
     - M4 and M5 for a unit (platform defaults). A part of a unit has the wide ports of an
       internal interface on a small die, so its pins may use M4 and M6 for horizontal edges, M5
       and M7 for vertical edges, and every track (``IO_PLACER_H``, ``IO_PLACER_V`` and
       ``PLACE_PINS_ARGS``). With the defaults the 1,423 pins of ``alr_cd_decide`` did not fit on
       its die (PPL-0024).
   * - Memory macros
     - the fakeram LEFs and LIBs of ``syn/config.mk``, placed by the flow's macro placer with
       ``MACRO_PLACE_HALO = 2 2``, ``5 5`` for ``alr_fetch``
   * - Rows near a macro
     - cut within 3 µm (``MACRO_ROWS_HALO_X`` and ``_Y``), 1 µm past the 2 µm halo of the
       macro power grid, and within 6 µm in ``alr_fetch``. With 2 µm the power grid of
       ``alr_nbr`` left a strip of rows above two macros unconnected and floorplanning stopped
       (PDN-0179).
   * - Setup repair
     - no margin, 20 ps for the bin window of ``alr_cabac_hpc`` (``SETUP_SLACK_MARGIN``)
   * - Hold repair
     - 10 ps margin (``HOLD_SLACK_MARGIN``), because hold is repaired on estimated wires and
       the routed wires can take a few picoseconds from it. Hold buffers may reach 60% of the
       instances (``ALR_HOLD_BUFFER_PERCENT``, passed to ``repair_timing`` by
       ``syn/pnr_hold.tcl`` after clock tree synthesis and after global routing). The flow's
       limit of 20% stopped ``alr_nbr``, whose macro write data pins have a 50 ps hold time.
       ``alr_nbr`` and ``alr_fetch`` use a 30 ps margin and a limit of 100% (see Results).
   * - Threads
     - ``JOBS`` (``NUM_CORES`` of the flow)

The settings that differ for one block answer a failure of that block, which Results describes.
None of them changes a clock, a port delay, the uncertainty, a corner or a limit of the
library.

A block of up to 40,000 cells is laid out whole. A larger one is laid out at a reduced size where
a parameter sets its size, and otherwise as its parts, each a module instantiated once in it and
named after that module without ``alr_``. ``syn/config.mk`` selects the reduced sizes only when
``make pnr`` sets ``LAYOUT``, and reads a part with the file list of its unit. A part laid out
alone sees its ports through the same 30% input and output delays as a unit does in synthesis,
so a path that runs between registers of the unit through two of its parts becomes a port to
port path with 40% of the period. The cell counts are from ``make synth SYN_UNIT=<unit>`` and
include the memory macros.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Block
     - Cells
     - Laid out as
   * - ``alr_regs``, ``alr_rc``, ``alr_nbr``, ``alr_nal``
     - up to 31,928
     - whole
   * - ``alr_fetch``
     - 39,506
     - whole at MAX_WIDTH 1920 (design ``alr_fetch_1920``, 21,595 cells), because at MAX_WIDTH
       7680 its row buffer alone is 92 macros
   * - ``alr_cd``
     - 84,913
     - its six parts ``cd_load``, ``cd_mbprep``, ``cd_blkprep``, ``cd_engine``, ``cd_rank`` and
       ``cd_decide``, which hold all but 5 of its cells
   * - ``alr_fd``
     - 166,870
     - its six parts ``fd_fetch``, ``fd_pred16``, ``fd_pred8``, ``fd_ref``, ``fd_satd`` and
       ``fd_sched`` (97,623 cells). Its own logic of 69,247 cells has no part and is not laid out.
   * - ``alr_chroma``
     - 209,921
     - its nine parts ``chroma_pred``, ``chroma_sad``, ``chroma_transform``, ``chroma_dc``,
       ``chroma_quant``, ``chroma_dequant``, ``chroma_inverse``, ``chroma_fill`` and
       ``chroma_out`` (181,885 cells). Its own logic of 28,036 cells is not laid out.
   * - ``alr_rec``
     - 530,649
     - its five parts ``rec_fwd``, ``rec_quant``, ``rec_dequant``, ``rec_dc`` and ``rec_inv``
       (421,757 cells, each past 40,000). Its own logic of 108,892 cells is not laid out.
   * - ``alr_se``
     - 516,256
     - its seven parts ``se_read``, ``se_prep``, ``se_seq``, ``se_gen``, ``se_reg_queue``,
       ``se_byp_queue`` and ``se_coef_buf`` (476,760 cells). Its two item FIFOs (27,778 cells)
       and own logic (11,718 cells) are not laid out.
   * - ``alr_cabac``
     - 151,511
     - its parts ``cabac_front``, ``cabac_hpc_range``, ``cabac_hpc_window``, ``cabac_merge``,
       ``cabac_low``, ``cabac_emit``, ``cabac_pack`` and ``cabac_hold``, and the context store
       ``cabac_hpc_ctx`` at 128 of its 460 contexts (design ``alr_cabac_hpc_ctx_128``; 80,048
       cells at 460). Its two larger FIFOs (22,466 cells) and the rest of its own logic (4,609
       cells) are not laid out.
   * - ``alr_top``
     - 1,775,496
     - its units as above. Its own logic, the clock gates and the wiring between the units, is
       not laid out.

Results
~~~~~~~

Every row of the table is measured by ``make pnr PNR_UNIT=<name>`` on the present RTL and
settings, except where a row says otherwise. The runs shared the eight-core machine with each
other, with ``.ci/run`` and with test builds, each at ``JOBS=2`` to ``JOBS=4`` and nice level 3 or
5, under a one-minute load average of 10 to 18. Run time is the sum of the flow's stages and
peak memory the largest of them, both read from the stage logs by ``syn/pnr_table.py``, so they
depend on that load. Slacks are in picoseconds, as the worst slack and the total negative slack
at each corner, on parasitics extracted from the routed layout. The power is OpenSTA's total at
WC and is given for information only.

.. list-table::
   :header-rows: 1
   :widths: 14 7 7 5 9 9 9 9 4 6 6 6 6 7

   * - Block
     - Cells
     - Area (µm²)
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted nets
     - Power (mW)
     - Run time (min)
     - Peak memory (GiB)
     - Result
   * - ``alr_rc``
     - 23,151
     - 3,149
     - 42%
     - +25.9 / 0
     - +46.9 / 0
     - +402.4 / 0
     - +8.8 / 0
     - 0
     - 0
     - 5.02
     - 126
     - 6.8
     - pass
   * - ``alr_nbr``
     - 6,016
     - 9,047
     - 42%
     - +61.8 / 0
     - +93.8 / 0
     - +400.7 / 0
     - +3.7 / 0
     - 0
     - 0
     - 10.00
     - 31
     - 5.3
     - pass
   * - ``alr_regs``, before ``o_ring_rdptr_moved``
     - 20,392
     - 2,765
     - 43%
     - +74.2 / 0
     - +53.7 / 0
     - +500.4 / 0
     - +10.8 / 0
     - 0
     - 0
     - 2.34
     - 38
     - 6.7
     - pass
   * - ``alr_nal``
     - 29,888
     - 4,345
     - 41%
     - +83.8 / 0
     - +40.9 / 0
     - +424.0 / 0
     - +8.3 / 0
     - 0
     - 0
     - 5.51
     - 123
     - 10.0
     - pass
   * - ``alr_cabac_hpc_window``
     - 12,664
     - 1,403
     - 41%
     - +35.7 / 0
     - +44.2 / 0
     - +496.0 / 0
     - +10.9 / 0
     - 0
     - 0
     - 6.18
     - 111
     - 4.7
     - pass
   * - ``alr_cabac_emit``
     - 4,249
     - 570
     - 42%
     - +31.0 / 0
     - +39.0 / 0
     - +706.5 / 0
     - +7.3 / 0
     - 0
     - 0
     - 0.60
     - 16
     - 1.9
     - pass
   * - ``alr_cabac_front``
     - 3,119
     - 361
     - 44%
     - +211.7 / 0
     - +54.3 / 0
     - +482.8 / 0
     - +11.4 / 0
     - 0
     - 0
     - 0.48
     - 14
     - 1.8
     - pass
   * - ``alr_cabac_hold``
     - 7,198
     - 3,822
     - 41%
     - +323.5 / 0
     - +34.1 / 0
     - +550.0 / 0
     - -6.7 / -9.0
     - 0
     - 0
     - 15.10
     - 35
     - 5.0
     - fail
   * - ``alr_cabac_hpc_range``
     - 5,253
     - 629
     - 48%
     - +32.6 / 0
     - +44.0 / 0
     - +608.4 / 0
     - +9.8 / 0
     - 0
     - 0
     - 1.89
     - 20
     - 2.0
     - pass
   * - ``alr_cabac_low``
     - 9,546
     - 1,078
     - 47%
     - -38.0 / -1400.7
     - +45.0 / 0
     - +662.3 / 0
     - +9.8 / 0
     - 0
     - 0
     - 4.75
     - 27
     - 2.9
     - fail
   * - ``alr_cabac_merge``
     - 3,053
     - 367
     - 50%
     - -368.0 / -997.5
     - +36.8 / 0
     - +211.4 / 0
     - +8.6 / 0
     - 0
     - 0
     - 0.41
     - 13
     - 1.7
     - fail
   * - ``alr_cabac_pack``
     - 2,826
     - 306
     - 50%
     - -198.1 / -10772.1
     - +39.7 / 0
     - +291.6 / 0
     - +8.6 / 0
     - 0
     - 0
     - 0.15
     - 13
     - 1.6
     - fail
   * - ``alr_cd_blkprep``
     - 15,563
     - 1,990
     - 44%
     - +200.2 / 0
     - +64.1 / 0
     - +577.0 / 0
     - +11.6 / 0
     - 0
     - 0
     - 7.47
     - 85
     - 4.9
     - pass
   * - ``alr_cd_decide``
     - 3,013
     - 443
     - 46%
     - +490.7 / 0
     - +36.2 / 0
     - +649.4 / 0
     - +6.4 / 0
     - 0
     - 0
     - 0.93
     - 17
     - 1.8
     - pass
   * - ``alr_cd_mbprep``
     - 9,286
     - 1,242
     - 43%
     - +461.4 / 0
     - +56.3 / 0
     - +599.3 / 0
     - +9.5 / 0
     - 0
     - 0
     - 3.30
     - 39
     - 3.2
     - pass
   * - ``alr_cd_rank``
     - 2,973
     - 389
     - 41%
     - +702.2 / 0
     - +41.5 / 0
     - +995.6 / 0
     - +8.3 / 0
     - 0
     - 0
     - 0.50
     - 21
     - 1.8
     - pass
   * - ``alr_chroma_dc``
     - 10,712
     - 1,312
     - 41%
     - +76.6 / 0
     - +41.4 / 0
     - +676.5 / 0
     - +6.5 / 0
     - 0
     - 0
     - 4.20
     - 46
     - 3.7
     - pass
   * - ``alr_chroma_fill``
     - 12,556
     - 1,835
     - 45%
     - +301.6 / 0
     - +45.1 / 0
     - +529.3 / 0
     - +9.2 / 0
     - 0
     - 0
     - 2.61
     - 53
     - 4.3
     - pass
   * - ``alr_chroma_out``
     - 13,661
     - 1,507
     - 49%
     - +417.2 / 0
     - +42.6 / 0
     - +573.2 / 0
     - +10.7 / 0
     - 0
     - 0
     - 1.89
     - 65
     - 4.5
     - pass
   * - ``alr_chroma_pred``
     - 7,693
     - 1,023
     - 42%
     - +187.6 / 0
     - +48.3 / 0
     - +778.7 / 0
     - +9.7 / 0
     - 0
     - 0
     - 3.56
     - 32
     - 3.3
     - pass
   * - ``alr_chroma_transform``
     - 9,317
     - 1,291
     - 43%
     - +522.7 / 0
     - +60.0 / 0
     - +931.3 / 0
     - +9.7 / 0
     - 0
     - 0
     - 8.08
     - 27
     - 3.3
     - pass
   * - ``alr_fd_pred8``
     - 7,496
     - 884
     - 45%
     - +31.6 / 0
     - +53.2 / 0
     - +341.4 / 0
     - +9.7 / 0
     - 0
     - 0
     - 1.09
     - 58
     - 3.0
     - pass
   * - ``alr_fd_ref``
     - 8,054
     - 1,135
     - 43%
     - +316.8 / 0
     - +52.8 / 0
     - +843.2 / 0
     - +10.8 / 0
     - 0
     - 0
     - 6.23
     - 31
     - 2.9
     - pass
   * - ``alr_fd_sched``
     - 1,461
     - 192
     - 44%
     - +106.0 / 0
     - +43.1 / 0
     - +434.9 / 0
     - +9.1 / 0
     - 0
     - 0
     - 0.24
     - 9
     - 1.4
     - pass
   * - ``alr_se_read``
     - 15,645
     - 2,576
     - 47%
     - -48.4 / -756.7
     - +31.5 / 0
     - +479.2 / 0
     - -1.1 / -1.3
     - 0
     - 0
     - 7.41
     - 69
     - 4.8
     - fail
   * - ``alr_se_seq``
     - 2,295
     - 301
     - 47%
     - +315.1 / 0
     - +39.9 / 0
     - +643.4 / 0
     - +9.1 / 0
     - 0
     - 0
     - 0.49
     - 15
     - 3.2
     - pass

The ``alr_rc`` and ``alr_nbr`` rows were taken earlier on the same RTL and settings. The
``alr_regs`` row is of the RTL before its read pointer move register (``o_ring_rdptr_moved``),
which has not been laid out.

``alr_nal`` wakes on the registered read pointer move of ``alr_regs`` and no longer compares
``i_ring_rdptr`` on the way to ``o_busy``. Before that change the layout missed WC setup by 28.4 ps
on that port to port path after routing, and by 52.1 ps after global routing in a run of this
session. On the present RTL the routed layout meets every check, with +83.8 ps at WC setup, from
``i_rst_n`` to ``o_busy``, and +8.3 ps at BC hold. Its detailed router took 7,148 violations after
its first pass to none after its fourth, with 10.0 GiB at its peak.

The bin window of ``alr_cabac_hpc`` missed WC setup by 3.1 ps on ``o_group[303]`` with the settings
of the other blocks, and by 3.3 ps after global routing in a run of this session, on a path from
``entry_r`` through the context forwarding to the output. Its setup repair now aims 20 ps above zero
and keeps the last-gasp pass, and global routing then ends at +17.3 ps on estimated wires. The
routed layout meets every check, with +35.7 ps at WC setup (from ``i_group_ready`` to a register)
and +10.9 ps at BC hold. A first run with these settings was stopped by the kernel in detailed
routing when the machine ran out of memory.

``alr_fetch`` at MAX_WIDTH 1920 routed with the 10 ps hold margin and missed BC hold by up to 27.6
ps on 19 endpoints. A run with a 50 ps margin found 3,604 hold endpoints after clock tree synthesis
and could not raise the worst of them, the chip enable (``ce_in``) of a row buffer macro, above
-145.2 ps in 2,070 iterations and 3,397 buffers. That chip enable comes from the read requests at
the ports through the bank arbiter, whose setup leaves little room for hold buffers. Its global
routing then stopped with a placement error (DPL-0036) on a slew repair buffer at a net of the
second row buffer bank. The present settings give the 24 macros a 5 µm halo, rows 6 µm away and a
35% utilization, with a 30 ps hold margin. With these settings global routing completed, and hold
met on estimated wires (+11.4 ps at BC, after 5,296 hold buffers at clock tree synthesis and 742
after global routing). WC setup missed by 76.9 ps (-141.6 ps in total) from ``i_chroma_rb_addr[13]``
through the bank arbiter to ``o_fd_rb_ready``, port to port, because the ready of one reader depends
on the addresses of the others. That path needs an RTL change, for example a request register ahead
of the arbiter, which has not been made. Its detailed router was stopped to leave the memory to the
other layouts. The run with the 10 ps margin, 40% utilization and the 2 µm halo had met WC setup
with +9.0 ps after routing, so the present settings trade its hold and placement failures for this
setup miss, and neither setting passes.

Five parts fail, on paths that the partition turns into port paths, on paths that need an RTL
change, or on macro hold:

* ``alr_cabac_merge`` misses WC setup by 368.0 ps on 23 endpoints, from ``i_coded`` to
  ``o_coded_pop``. Inside ``alr_cabac`` the coded input comes from the coded FIFO or straight
  from the registers of the stage before it, and the pop ends at that FIFO and at
  ``head_taken_r``, so the path runs between registers and meets in ``make synth
  SYN_UNIT=cabac``. Laid out alone it has 40% of the period.
* ``alr_cabac_pack`` misses WC setup by 198.1 ps on 85 endpoints, from ``i_desc`` to
  ``o_out_item``. Inside ``alr_cabac`` the descriptor comes from the descriptor FIFO or straight
  from the registers of the stage before it, and the item is loaded into ``item_r``, so this path
  too runs between registers of the unit.
* ``alr_cabac_low`` misses WC setup by 38.0 ps on 76 endpoints, from ``i_seg`` into the sum
  register ``sum_r``, an input to register path with 70% of the period. Whether it is the same
  path inside ``alr_cabac``, where ``i_seg`` comes from ``alr_cabac_merge``, has not been worked
  out.
* ``alr_cabac_hold`` misses BC hold by 6.7 ps on two endpoints, from ``write_addr_r`` to a pin
  of a hold RAM macro, with the 10 ps hold margin. The macro blocks ``alr_nbr`` and ``alr_fetch``
  are repaired with 30 ps for this reason, and that setting has not been tried on this part.
* ``alr_se_read`` misses WC setup by 48.4 ps on 23 endpoints, from the read data of a top line
  macro (``u_top_line``) through the neighbour decode to ``o_item``, and BC hold by 1.1 ps on two
  endpoints. The output has 70% of the period after the macro's own read time, and a register
  between the macro and the decode would shorten it, which has not been made.

Not laid out
~~~~~~~~~~~~

These blocks of ``PNR_UNITS`` have no finished layout, so ``make pnr`` does not pass. The cell
counts are from ``make synth SYN_UNIT=<unit>``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Block
     - Cells
     - Reason
   * - ``alr_rec_quant``, ``alr_rec_inv``, ``alr_rec_dequant``, ``alr_rec_dc``, ``alr_rec_fwd``
     - 142,126, 97,131, 65,178, 61,329, 55,993
     - Not started. Each is past 40,000 cells with no part and no size parameter, and above the
       memory of one layout on this machine (about 18 GB for 60,000 cells).
   * - ``alr_se_coef_buf``, ``alr_se_prep``, ``alr_chroma_quant``
     - 307,516, 76,668, 60,958
     - Not started, for the same reason
   * - ``alr_fetch`` at MAX_WIDTH 1920
     - 21,595
     - Misses WC setup by 76.9 ps after global routing on a port to port path through the bank
       arbiter, and its detailed router was stopped to leave the memory to the other layouts (see
       Results)
   * - ``alr_cd_load``, ``alr_fd_pred16``, ``alr_chroma_inverse``
     - 20,034, 16,749, 22,464
     - Stopped by the kernel in detailed routing, when the machine ran out of memory with several
       layouts and ``.ci/run`` beside them. Not repeated in the time available.
   * - ``alr_chroma_dequant``, ``alr_se_byp_queue``, ``alr_se_reg_queue``
     - 23,862, 14,462, 22,768
     - Stopped in detailed routing to leave the memory to ``alr_nal``, ``alr_fetch`` and the bin
       window. ``alr_se_byp_queue`` had 13,030 violations after its first pass and
       ``alr_se_reg_queue`` about 2,400 in its fourth. Not repeated in the time available.
   * - ``alr_cd_engine``, ``alr_fd_fetch``, ``alr_fd_satd``, ``alr_se_gen``
     - 36,642, 25,073, 39,739, 41,962
     - Not started in the time available
   * - ``alr_cabac_hpc_ctx`` at 128 contexts, ``alr_chroma_sad``, and ``alr_regs`` with
       ``o_ring_rdptr_moved``
     - not measured at 128 contexts, 25,984, 19,126
     - Stopped in detailed routing at the end of the time available

The own logic of ``alr_fd`` (69,247 cells), ``alr_chroma`` (28,036), ``alr_rec`` (108,892),
``alr_se`` (39,496 with its item FIFOs), ``alr_cabac`` (27,075 with its two larger FIFOs) and
``alr_top`` is in no block of ``PNR_UNITS``, so it has never been placed or routed. Laying it out
would take the flow's hierarchical mode, with the parts as macros.

Not run
-------

* Hold is not judged before the clock tree exists. The unit reports list hold slacks from
  -18 ps to -8 ps on paths from input ports with 20 ps of minimum delay, and -70 ps from
  ``i_chroma_wr_data`` to the write data of an ``alr_nbr`` macro, whose hold time is longer.
* ``make pnr`` was not run as one command over all of ``PNR_UNITS``. Its blocks were run one by
  one with ``PNR_UNIT``, several side by side, as Results describes. The blocks of "Not laid out"
  were not finished, and the present ``alr_regs`` was not laid out to the end.
* The gate-level simulation of the synthesized netlists is described in the verification manual.
